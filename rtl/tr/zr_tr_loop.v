// Timing loop, coarse word and fine phase

module zr_tr_loop (
    clk,
    rst_n,
    loop_err_s8,
    loop_sb_s7,
    loop_sb_s8,
    csr_tr_en,
    csr_tr_kp,
    csr_tr_ki,
    csr_tr_dly,
    csr_tr_ivl,
    csr_tr_gkp,
    csr_tr_gki,
    mon_tim_lock,
    loop_mu_c1,
    loop_sat_c1,
    syn_phase,
    syn_stb
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer ERR_W = 32;
  localparam integer TAU_W = 32;
  localparam integer INT_W = 32;
  localparam integer COARSE_W = 16;
  localparam integer COARSE_FRAC = 8;
  localparam integer TAU_FRAC = 24;
  localparam integer COARSE_SHIFT = TAU_FRAC - COARSE_FRAC;
  localparam integer MU_W = 16;
  localparam integer MU_SHIFT = TAU_FRAC - 15;
  localparam integer MU_LIMIT = 1 << 14;
  localparam integer ROUND_W = TAU_W - MU_SHIFT;
  localparam integer PROP_SHIFT = 4;
  localparam integer PROP_WIDE_W = ERR_W + PROP_SHIFT + 1;
  localparam integer INT_SHIFT = 13;
  localparam integer INT_WIDE_W = ERR_W + INT_SHIFT + 1;
  localparam integer INT_STEP_W = INT_W + 2;
  localparam integer INT_SUM_W = INT_STEP_W + 1;
  localparam integer INT_TO_TAU = 8;
  localparam integer RATE_SHIFT = 12;
  localparam integer RATE_W = INT_W - RATE_SHIFT;
  localparam integer SPAN_W = 11;
  localparam integer SPAN_FIX = 2 * ZR_LAT_FE - 3;
  localparam integer LEAD_W = RATE_W + SPAN_W;
  localparam integer LEAD_TO_TAU = 3;
  localparam integer COARSE_HALF = 1 << (COARSE_SHIFT - 1);
  localparam integer STEP_MAX = 127;
  localparam integer STEP_MIN = -128;
  // Keep ZR_LAT_FE at 6 or more, because the weights take six cycles and the
  // delay line tap cannot go below the programmed delay.
  localparam integer LINE_OFS = ZR_LAT_FE - 6;
  localparam integer LINE_LEN = (1 << ZR_TR_DLY_W) + LINE_OFS;
  localparam integer LINE_IDX_W = $clog2(LINE_LEN);
  localparam integer SAT_DELAY = 11;
  localparam integer KP_MAX = (1 << ZR_TR_KP_W) - 1;
  localparam integer KI_MAX = (1 << ZR_TR_KI_W) - 1;
  localparam integer RST_KP_SUM = ZR_RST_TR_KP + ZR_RST_TR_GEAR_KP;
  localparam integer RST_KI_SUM = ZR_RST_TR_KI + ZR_RST_TR_GEAR_KI;
  localparam integer RST_KP_GEARED = (RST_KP_SUM > KP_MAX) ? KP_MAX : RST_KP_SUM;
  localparam integer RST_KI_GEARED = (RST_KI_SUM > KI_MAX) ? KI_MAX : RST_KI_SUM;

  input wire clk;
  input wire rst_n;
  input wire [ERR_W-1:0] loop_err_s8;
  input wire [ZR_SB_W-1:0] loop_sb_s7;
  input wire [ZR_SB_W-1:0] loop_sb_s8;
  input wire csr_tr_en;
  input wire [ZR_TR_KP_W-1:0] csr_tr_kp;
  input wire [ZR_TR_KI_W-1:0] csr_tr_ki;
  input wire [ZR_TR_DLY_W-1:0] csr_tr_dly;
  input wire [ZR_TR_IVL_W-1:0] csr_tr_ivl;
  input wire [ZR_TR_GEAR_W-1:0] csr_tr_gkp;
  input wire [ZR_TR_GEAR_W-1:0] csr_tr_gki;
  input wire mon_tim_lock;
  output reg [MU_W-1:0] loop_mu_c1;
  output reg loop_sat_c1;
  output wire [ZR_SYN_W-1:0] syn_phase;
  output reg syn_stb;

  // settings of the beat at the loop input, and the active copy behind it
  reg tr_en_s8;
  reg [ZR_TR_KP_W-1:0] tr_kp_s8;
  reg [ZR_TR_KI_W-1:0] tr_ki_s8;
  reg [ZR_TR_DLY_W-1:0] tr_dly_s8;
  reg [ZR_TR_IVL_W-1:0] tr_ivl_s8;
  reg [ZR_TR_KP_W-1:0] tr_kp_geared_s8;
  reg [ZR_TR_KI_W-1:0] tr_ki_geared_s8;
  reg tr_en_act;
  reg [ZR_TR_DLY_W-1:0] tr_dly_act;
  reg [ZR_TR_IVL_W-1:0] tr_ivl_act;
  reg [ZR_TR_GEAR_W-1:0] tr_gkp_s8;
  reg [ZR_TR_GEAR_W-1:0] tr_gki_s8;

  // loop filter
  reg signed [TAU_W-1:0] tr_prop_base_s9;
  reg signed [TAU_W-1:0] tr_prop_geared_s9;
  reg signed [INT_STEP_W-1:0] tr_int_step_base_s9;
  reg signed [INT_STEP_W-1:0] tr_int_step_geared_s9;
  reg tr_lock_s9;
  reg tr_upd_s9;
  reg tr_hold_s9;
  reg tr_reacq_s9;
  reg [SAT_DELAY-1:0] tr_sat_line;
  reg signed [TAU_W-1:0] tr_tau;
  reg signed [INT_W-1:0] tr_int;

  // coarse decisions
  reg [ZR_TR_IVL_W-1:0] tr_ivl_cnt;
  reg tr_dec_vld_d1;
  reg signed [TAU_W-1:0] tr_dec_tau_d1;
  reg signed [LEAD_W-1:0] tr_dec_lead_d1;
  reg tr_dec_vld_d2;
  reg [COARSE_W-1:0] tr_dec_target_d2;
  reg [COARSE_W-1:0] tr_coarse;
  reg [COARSE_W-1:0] tr_line[0:LINE_LEN-1];
  reg [COARSE_W-1:0] tr_applied;

  reg tr_switch_s7;
  reg tr_en_s7;
  reg [ZR_TR_KP_W-1:0] tr_kp_s7;
  reg [ZR_TR_KI_W-1:0] tr_ki_s7;
  reg [ZR_TR_DLY_W-1:0] tr_dly_s7;
  reg [ZR_TR_IVL_W-1:0] tr_ivl_s7;
  reg [ZR_TR_GEAR_W-1:0] tr_gkp_s7;
  reg [ZR_TR_GEAR_W-1:0] tr_gki_s7;
  reg [ZR_TR_KP_W:0] tr_kp_sum;
  reg [ZR_TR_KI_W:0] tr_ki_sum;
  // verilator lint_off UNUSEDSIGNAL
  reg [ZR_TR_KP_W-1:0] tr_kp_gear;
  // verilator lint_on UNUSEDSIGNAL
  reg signed [TAU_W-1:0] tr_prop_base_next;
  reg signed [TAU_W-1:0] tr_prop_geared_next;
  reg signed [INT_STEP_W-1:0] tr_int_step_base_next;
  reg signed [INT_STEP_W-1:0] tr_int_step_geared_next;
  reg signed [TAU_W-1:0] tr_prop_s9;
  reg signed [INT_STEP_W-1:0] tr_int_step_s9;
  reg signed [INT_SUM_W-1:0] tr_int_sum;
  reg signed [INT_W-1:0] tr_int_next;
  reg signed [TAU_W-1:0] tr_tau_next;
  reg [ZR_TR_IVL_W-1:0] tr_ivl_eff;
  reg signed [RATE_W-1:0] tr_rate;
  reg [SPAN_W-1:0] tr_ivl_wide;
  reg [SPAN_W-1:0] tr_span;
  reg signed [TAU_W-1:0] tr_lead_wide;
  reg [LINE_IDX_W-1:0] tr_line_tap;
  // verilator lint_off UNUSEDSIGNAL
  reg signed [TAU_W-1:0] tr_target_sum;
  // verilator lint_on UNUSEDSIGNAL
  reg signed [COARSE_W-1:0] tr_step_diff;
  reg signed [COARSE_W-1:0] tr_step;
  reg signed [TAU_W-1:0] tr_fine;
  reg signed [ROUND_W-1:0] tr_fine_round;

  wire tr_vld_s8 = loop_sb_s8[ZR_SB_VLD];
  wire tr_reacq_s8 = loop_sb_s8[ZR_SB_REACQ];
  wire tr_scmt_s8 = loop_sb_s8[ZR_SB_SCMT];
  wire tr_soff_zero_s8 = (loop_sb_s8[ZR_SB_SOFF_LSB+:ZR_SOFF_W] == {ZR_SOFF_W{1'b0}});
  wire tr_scmt_s7 = loop_sb_s7[ZR_SB_SCMT];
  wire tr_soff_zero_s7 = (loop_sb_s7[ZR_SB_SOFF_LSB+:ZR_SOFF_W] == {ZR_SOFF_W{1'b0}});

  integer i;

  // Scale the error by a proportional shift, round and saturate
  function automatic signed [TAU_W-1:0] prop_scale;
    input [ERR_W-1:0] err;
    input [ZR_TR_KP_W-1:0] kp;
    reg signed [PROP_WIDE_W-1:0] half;
    reg signed [PROP_WIDE_W-1:0] wide;
    begin
      half = (kp == {ZR_TR_KP_W{1'b0}}) ? {PROP_WIDE_W{1'b0}} :
          $signed({{(PROP_WIDE_W - 1) {1'b0}}, 1'b1}) <<< (kp - 1'b1);
      wide = ($signed({err[ERR_W-1], err, {PROP_SHIFT{1'b0}}}) + half) >>> kp;
      if (wide > $signed({{(PROP_WIDE_W - TAU_W + 1) {1'b0}}, {(TAU_W - 1) {1'b1}}})) begin
        prop_scale = {1'b0, {(TAU_W - 1) {1'b1}}};
      end else if (wide < $signed({{(PROP_WIDE_W - TAU_W + 1) {1'b1}}, {(TAU_W - 1) {1'b0}}})) begin
        prop_scale = {1'b1, {(TAU_W - 1) {1'b0}}};
      end else begin
        prop_scale = wide[TAU_W-1:0];
      end
    end
  endfunction

  // Scale the error by an integral shift, round and saturate
  function automatic signed [INT_STEP_W-1:0] int_scale;
    input [ERR_W-1:0] err;
    input [ZR_TR_KI_W-1:0] ki;
    reg signed [INT_WIDE_W-1:0] half;
    reg signed [INT_WIDE_W-1:0] wide;
    begin
      half = (ki == {ZR_TR_KI_W{1'b0}}) ? {INT_WIDE_W{1'b0}} :
          $signed({{(INT_WIDE_W - 1) {1'b0}}, 1'b1}) <<< (ki - 1'b1);
      wide = ($signed({err[ERR_W-1], err, {INT_SHIFT{1'b0}}}) + half) >>> ki;
      if (wide > $signed({{(INT_WIDE_W - INT_STEP_W + 1) {1'b0}}, {(INT_STEP_W - 1) {1'b1}}})) begin
        int_scale = {1'b0, {(INT_STEP_W - 1) {1'b1}}};
      end else if (wide < $signed(
              {{(INT_WIDE_W - INT_STEP_W + 1) {1'b1}}, {(INT_STEP_W - 1) {1'b0}}}
          )) begin
        int_scale = {1'b1, {(INT_STEP_W - 1) {1'b0}}};
      end else begin
        int_scale = wide[INT_STEP_W-1:0];
      end
    end
  endfunction

  // Pick the settings of the beat a cycle before it reaches the loop, with
  // the gear sums, so that the gain shifts start from registers. The csr_tr_*
  // inputs are sampled a cycle early, which the lock of the shadow bank covers.
  always @* begin
    tr_switch_s7 = (tr_scmt_s8 && !tr_soff_zero_s8) || (tr_scmt_s7 && tr_soff_zero_s7);
    tr_en_s7 = tr_switch_s7 ? csr_tr_en : tr_en_s8;
    tr_kp_s7 = tr_switch_s7 ? csr_tr_kp : tr_kp_s8;
    tr_ki_s7 = tr_switch_s7 ? csr_tr_ki : tr_ki_s8;
    tr_dly_s7 = tr_switch_s7 ? csr_tr_dly : tr_dly_s8;
    tr_ivl_s7 = tr_switch_s7 ? csr_tr_ivl : tr_ivl_s8;
    tr_gkp_s7 = tr_switch_s7 ? csr_tr_gkp : tr_gkp_s8;
    tr_gki_s7 = tr_switch_s7 ? csr_tr_gki : tr_gki_s8;
    tr_kp_sum = {1'b0, tr_kp_s7} + {{(ZR_TR_KP_W + 1 - ZR_TR_GEAR_W) {1'b0}}, tr_gkp_s7};
    tr_ki_sum = {1'b0, tr_ki_s7} + {{(ZR_TR_KI_W + 1 - ZR_TR_GEAR_W) {1'b0}}, tr_gki_s7};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_en_s8 <= ZR_RST_TR_EN[0];
      tr_kp_s8 <= ZR_RST_TR_KP[ZR_TR_KP_W-1:0];
      tr_ki_s8 <= ZR_RST_TR_KI[ZR_TR_KI_W-1:0];
      tr_dly_s8 <= ZR_RST_TR_DLY[ZR_TR_DLY_W-1:0];
      tr_ivl_s8 <= ZR_RST_TR_IVL[ZR_TR_IVL_W-1:0];
      tr_gkp_s8 <= ZR_RST_TR_GEAR_KP[ZR_TR_GEAR_W-1:0];
      tr_gki_s8 <= ZR_RST_TR_GEAR_KI[ZR_TR_GEAR_W-1:0];
      tr_kp_geared_s8 <= RST_KP_GEARED[ZR_TR_KP_W-1:0];
      tr_ki_geared_s8 <= RST_KI_GEARED[ZR_TR_KI_W-1:0];
      tr_en_act <= ZR_RST_TR_EN[0];
      tr_dly_act <= ZR_RST_TR_DLY[ZR_TR_DLY_W-1:0];
      tr_ivl_act <= ZR_RST_TR_IVL[ZR_TR_IVL_W-1:0];
    end else begin
      tr_en_s8 <= tr_en_s7;
      tr_kp_s8 <= tr_kp_s7;
      tr_ki_s8 <= tr_ki_s7;
      tr_dly_s8 <= tr_dly_s7;
      tr_ivl_s8 <= tr_ivl_s7;
      tr_gkp_s8 <= tr_gkp_s7;
      tr_gki_s8 <= tr_gki_s7;
      tr_kp_geared_s8 <= tr_kp_sum[ZR_TR_KP_W] ? KP_MAX[ZR_TR_KP_W-1:0] : tr_kp_sum[ZR_TR_KP_W-1:0];
      tr_ki_geared_s8 <= tr_ki_sum[ZR_TR_KI_W] ? KI_MAX[ZR_TR_KI_W-1:0] : tr_ki_sum[ZR_TR_KI_W-1:0];
      tr_en_act <= tr_en_s8;
      tr_dly_act <= tr_dly_s8;
      tr_ivl_act <= tr_ivl_s8;
    end
  end

  // Keep the geared kp of the beat for the lock bench only. The loop selects
  // between both registered terms at s9.
  always @* begin
    tr_kp_gear = mon_tim_lock ? tr_kp_geared_s8 : tr_kp_s8;
  end

  // scale the error by both gears' gains
  always @* begin
    tr_prop_base_next = prop_scale(loop_err_s8, tr_kp_s8);
    tr_prop_geared_next = prop_scale(loop_err_s8, tr_kp_geared_s8);
    tr_int_step_base_next = int_scale(loop_err_s8, tr_ki_s8);
    tr_int_step_geared_next = int_scale(loop_err_s8, tr_ki_geared_s8);
  end

  // Register the timing lock and both terms, and select only after the
  // registers. The lock arrives late from zr_mon and otherwise sets the
  // shifters' critical path.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_prop_base_s9 <= {TAU_W{1'b0}};
      tr_prop_geared_s9 <= {TAU_W{1'b0}};
      tr_int_step_base_s9 <= {INT_STEP_W{1'b0}};
      tr_int_step_geared_s9 <= {INT_STEP_W{1'b0}};
      tr_lock_s9 <= 1'b0;
      tr_upd_s9 <= 1'b0;
      tr_hold_s9 <= 1'b0;
      tr_reacq_s9 <= 1'b0;
    end else begin
      tr_prop_base_s9 <= tr_prop_base_next;
      tr_prop_geared_s9 <= tr_prop_geared_next;
      tr_int_step_base_s9 <= tr_int_step_base_next;
      tr_int_step_geared_s9 <= tr_int_step_geared_next;
      tr_lock_s9 <= mon_tim_lock;
      tr_upd_s9 <= tr_vld_s8 && tr_en_s8 && !tr_reacq_s8;
      tr_hold_s9 <= tr_sat_line[SAT_DELAY-1];
      tr_reacq_s9 <= tr_reacq_s8;
    end
  end

  // select the gear of the beat
  always @* begin
    tr_prop_s9 = tr_lock_s9 ? tr_prop_geared_s9 : tr_prop_base_s9;
    tr_int_step_s9 = tr_lock_s9 ? tr_int_step_geared_s9 : tr_int_step_base_s9;
  end

  // A beat interpolated at a saturated fine phase says nothing about tau, so
  // its error is dropped and tau coasts on the integrator until the coarse
  // word has caught up.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_sat_line <= {SAT_DELAY{1'b0}};
    end else begin
      tr_sat_line <= {tr_sat_line[SAT_DELAY-2:0], loop_sat_c1};
    end
  end

  // update the phase and the integrator
  always @* begin
    tr_int_sum = {{(INT_SUM_W - INT_W) {tr_int[INT_W-1]}}, tr_int}
        + {{(INT_SUM_W - INT_STEP_W) {tr_int_step_s9[INT_STEP_W-1]}}, tr_int_step_s9};
    if (tr_int_sum > $signed({{(INT_SUM_W - INT_W + 1) {1'b0}}, {(INT_W - 1) {1'b1}}})) begin
      tr_int_next = {1'b0, {(INT_W - 1) {1'b1}}};
    end else if (tr_int_sum < $signed(
            {{(INT_SUM_W - INT_W + 1) {1'b1}}, {(INT_W - 1) {1'b0}}}
        )) begin
      tr_int_next = {1'b1, {(INT_W - 1) {1'b0}}};
    end else begin
      tr_int_next = tr_int_sum[INT_W-1:0];
    end
    tr_tau_next = tr_tau + tr_prop_s9 + (tr_int >>> INT_TO_TAU);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_tau <= {TAU_W{1'b0}};
      tr_int <= {INT_W{1'b0}};
    end else if (tr_reacq_s9) begin
      tr_tau <= {TAU_W{1'b0}};
      tr_int <= {INT_W{1'b0}};
    end else if (tr_upd_s9 && tr_hold_s9) begin
      tr_tau <= tr_tau + (tr_int >>> INT_TO_TAU);
    end else if (tr_upd_s9) begin
      tr_tau <= tr_tau_next;
      tr_int <= tr_int_next;
    end
  end

  // lead the coarse word by the rate times the delay
  always @* begin
    tr_ivl_eff = tr_ivl_act;
    if (tr_ivl_act == {ZR_TR_IVL_W{1'b0}}) begin
      tr_ivl_eff = {{(ZR_TR_IVL_W - 1) {1'b0}}, 1'b1};
    end
    tr_rate = tr_en_act ? tr_int[INT_W-1:RATE_SHIFT] : {RATE_W{1'b0}};
    tr_ivl_wide = {{(SPAN_W - ZR_TR_IVL_W) {1'b0}}, tr_ivl_eff};
    tr_span = {2'b00, tr_dly_act, 1'b0} + SPAN_FIX[SPAN_W-1:0] + tr_ivl_wide;
    tr_lead_wide = {{(TAU_W - LEAD_W) {tr_dec_lead_d1[LEAD_W-1]}}, tr_dec_lead_d1} <<< LEAD_TO_TAU;
    tr_target_sum = tr_dec_tau_d1 + tr_lead_wide + $signed(COARSE_HALF[TAU_W-1:0]);
    tr_step_diff = tr_dec_target_d2 - tr_coarse;
    tr_line_tap = {{(LINE_IDX_W - ZR_TR_DLY_W) {1'b0}}, tr_dly_act} + LINE_OFS[LINE_IDX_W-1:0];
    if (tr_step_diff > $signed(STEP_MAX[COARSE_W-1:0])) begin
      tr_step = STEP_MAX[COARSE_W-1:0];
    end else if (tr_step_diff < $signed(STEP_MIN[COARSE_W-1:0])) begin
      tr_step = STEP_MIN[COARSE_W-1:0];
    end else begin
      tr_step = tr_step_diff;
    end
  end

  // decide the coarse word every interval
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_ivl_cnt <= {ZR_TR_IVL_W{1'b0}};
      tr_dec_vld_d1 <= 1'b0;
      tr_dec_tau_d1 <= {TAU_W{1'b0}};
      tr_dec_lead_d1 <= {LEAD_W{1'b0}};
      tr_dec_vld_d2 <= 1'b0;
      tr_dec_target_d2 <= {COARSE_W{1'b0}};
      tr_coarse <= {COARSE_W{1'b0}};
      syn_stb <= 1'b0;
    end else if (tr_reacq_s9) begin
      tr_ivl_cnt <= tr_ivl_eff - 1'b1;
      tr_dec_vld_d1 <= 1'b0;
      tr_dec_vld_d2 <= 1'b0;
      tr_coarse <= {COARSE_W{1'b0}};
      syn_stb <= (tr_coarse[ZR_SYN_W-1:0] != {ZR_SYN_W{1'b0}});
    end else begin
      if (tr_ivl_cnt == {ZR_TR_IVL_W{1'b0}}) begin
        tr_ivl_cnt <= tr_ivl_eff - 1'b1;
      end else begin
        tr_ivl_cnt <= tr_ivl_cnt - 1'b1;
      end
      tr_dec_vld_d1 <= (tr_ivl_cnt == {ZR_TR_IVL_W{1'b0}});
      tr_dec_tau_d1 <= tr_tau;
      tr_dec_lead_d1 <= tr_rate * $signed({1'b0, tr_span});
      tr_dec_vld_d2 <= tr_dec_vld_d1;
      tr_dec_target_d2 <= tr_target_sum[TAU_W-1:COARSE_SHIFT];
      if (tr_dec_vld_d2 && (tr_step != {COARSE_W{1'b0}})) begin
        tr_coarse <= tr_coarse + tr_step;
        syn_stb   <= 1'b1;
      end else begin
        syn_stb <= 1'b0;
      end
    end
  end

  assign syn_phase = tr_coarse[ZR_SYN_W-1:0];

  // follow the coarse word through the synthesizer and ADC delay
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < LINE_LEN; i = i + 1) begin
        tr_line[i] <= {COARSE_W{1'b0}};
      end
      tr_applied <= {COARSE_W{1'b0}};
    end else if (tr_reacq_s9) begin
      for (i = 0; i < LINE_LEN; i = i + 1) begin
        tr_line[i] <= {COARSE_W{1'b0}};
      end
      tr_applied <= {COARSE_W{1'b0}};
    end else begin
      tr_line[0] <= tr_coarse;
      for (i = 1; i < LINE_LEN; i = i + 1) begin
        tr_line[i] <= tr_line[i-1];
      end
      tr_applied <= tr_line[tr_line_tap];
    end
  end

  // form and clamp the fine phase
  always @* begin
    tr_fine = tr_tau - {tr_applied, {COARSE_SHIFT{1'b0}}};
    tr_fine_round = tr_fine[TAU_W-1:MU_SHIFT] + {{(ROUND_W - 1) {1'b0}}, tr_fine[MU_SHIFT-1]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_mu_c1  <= {MU_W{1'b0}};
      loop_sat_c1 <= 1'b0;
    end else if (tr_fine_round > $signed(MU_LIMIT[ROUND_W-1:0])) begin
      loop_mu_c1  <= MU_LIMIT[MU_W-1:0];
      loop_sat_c1 <= 1'b1;
    end else if (tr_fine_round < -$signed(MU_LIMIT[ROUND_W-1:0])) begin
      loop_mu_c1  <= -MU_LIMIT[MU_W-1:0];
      loop_sat_c1 <= 1'b1;
    end else begin
      loop_mu_c1  <= tr_fine_round[MU_W-1:0];
      loop_sat_c1 <= 1'b0;
    end
  end

endmodule
