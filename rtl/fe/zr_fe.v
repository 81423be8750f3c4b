// Front end

module zr_fe (
    clk,
    rst_n,
    adc_xi,
    adc_xq,
    adc_yi,
    adc_yq,
    csr_sb,
    csr_dc_en,
    csr_dc_shift,
    csr_gs_en,
    csr_gs_frz,
    csr_gs_blk,
    csr_gs_step,
    csr_gs_pwr,
    csr_gain_xi,
    csr_gain_xq,
    csr_gain_yi,
    csr_gain_yq,
    csr_skew_x,
    csr_skew_y,
    fe_xi,
    fe_xq,
    fe_yi,
    fe_yq,
    fe_sb,
    fe_pow,
    fe_sat,
    fe_dual_xi,
    fe_dual_xq,
    fe_dual_yi,
    fe_dual_yq
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer ADC_BUS_W = ZR_SMPS * ZR_ADC_W;
  localparam integer SMP_BUS_W = ZR_SMPS * ZR_SMP_W;
  localparam integer ADC_LANES = 4;
  localparam integer LANES_BUS_W = ADC_LANES * SMP_BUS_W;
  localparam integer SB_STAGES = ZR_LAT_FE + 3;
  localparam integer POW_STAGES = ZR_LAT_FE - 6;
  localparam integer SAT_GROUP = 16;
  localparam integer SAT_GROUPS = (ADC_LANES * ZR_SMPS + SAT_GROUP - 1) / SAT_GROUP;
  localparam integer SAT_GROUP_W = 5;
  localparam integer GS_COUNT_W = (1 << ZR_GS_BLK_W) + 1;
  localparam integer GS_SHIFT_W = ZR_GS_BLK_W + 1;
  localparam integer GS_ACC_W = 48;
  localparam integer GS_TARGET_W = ZR_GS_PWR_W + 8;
  localparam [GS_ACC_W-1:0] GS_SMPS = {{(GS_ACC_W - 32) {1'b0}}, ZR_SMPS[31:0]};
  localparam integer SLOT_BUS_W = ZR_DUAL_SLOTS * ZR_SMP_W;
  localparam integer CROSS_W = 18;
  localparam integer REM_W = 8;
  localparam [REM_W-1:0] BEAT_SMPS = ZR_SMPS[REM_W-1:0];
  localparam [REM_W-1:0] DUAL_SPAN = ZR_DUAL_SPAN[REM_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [ADC_BUS_W-1:0] adc_xi;
  input wire [ADC_BUS_W-1:0] adc_xq;
  input wire [ADC_BUS_W-1:0] adc_yi;
  input wire [ADC_BUS_W-1:0] adc_yq;
  input wire [ZR_SB_W-1:0] csr_sb;
  input wire csr_dc_en;
  input wire [ZR_DC_SHIFT_W-1:0] csr_dc_shift;
  input wire csr_gs_en;
  input wire csr_gs_frz;
  input wire [ZR_GS_BLK_W-1:0] csr_gs_blk;
  input wire [ZR_GS_STEP_W-1:0] csr_gs_step;
  input wire [ZR_GS_PWR_W-1:0] csr_gs_pwr;
  input wire [ZR_GAIN_W-1:0] csr_gain_xi;
  input wire [ZR_GAIN_W-1:0] csr_gain_xq;
  input wire [ZR_GAIN_W-1:0] csr_gain_yi;
  input wire [ZR_GAIN_W-1:0] csr_gain_yq;
  input wire [ZR_SKEW_W-1:0] csr_skew_x;
  input wire [ZR_SKEW_W-1:0] csr_skew_y;
  output wire [SMP_BUS_W-1:0] fe_xi;
  output wire [SMP_BUS_W-1:0] fe_xq;
  output wire [SMP_BUS_W-1:0] fe_yi;
  output wire [SMP_BUS_W-1:0] fe_yq;
  output wire [ZR_SB_W-1:0] fe_sb;
  output wire [ZR_POW_W-1:0] fe_pow;
  output wire [ZR_FE_SAT_W-1:0] fe_sat;
  output wire [SLOT_BUS_W-1:0] fe_dual_xi;
  output wire [SLOT_BUS_W-1:0] fe_dual_xq;
  output wire [SLOT_BUS_W-1:0] fe_dual_yi;
  output wire [SLOT_BUS_W-1:0] fe_dual_yq;

  reg [ZR_SB_W-1:0] fe_sb_q[1:SB_STAGES];
  reg fe_dc_en_act;
  reg [ZR_DC_SHIFT_W-1:0] fe_dc_shift_s4;
  reg [ZR_GAIN_W-1:0] fe_gain_act[0:ADC_LANES-1];
  reg [ZR_GAIN_W-1:0] fe_gain_new[0:ADC_LANES-1];
  reg [ZR_SMPS-1:0] fe_new_s2;
  reg [ZR_SMPS-1:0] fe_new_s4;
  reg [ZR_SKEW_W-1:0] fe_skew_x_act;
  reg [ZR_SKEW_W-1:0] fe_skew_y_act;
  reg [ZR_SKEW_W-1:0] fe_skew_x_new;
  reg [ZR_SKEW_W-1:0] fe_skew_y_new;
  reg [ZR_SKEW_W-1:0] fe_mu_old_s4[0:ADC_LANES-1];
  reg [ZR_SKEW_W-1:0] fe_mu_new_s4[0:ADC_LANES-1];
  reg fe_gs_en_act;
  reg fe_gs_frz_act;
  reg [ZR_GS_BLK_W-1:0] fe_gs_blk_act;
  reg [ZR_GS_STEP_W-1:0] fe_gs_step_act;
  reg [ZR_GS_PWR_W-1:0] fe_gs_pwr_act;
  reg fe_gs_pend;
  reg [GS_COUNT_W-1:0] fe_gs_count_q;
  reg fe_gs_done_s13;
  reg fe_gs_frz_s13;
  reg [GS_ACC_W-1:0] fe_gs_target_s13;
  reg fe_gs_upd_s14;
  reg [GS_SHIFT_W-1:0] fe_gs_shift_s12;
  reg [ZR_POW_W-1:0] fe_pow_q[1:POW_STAGES];
  reg [SAT_GROUP_W-1:0] fe_sat_grp_s5[0:SAT_GROUPS-1];
  reg [ZR_FE_SAT_W-1:0] fe_sat_q[6:ZR_LAT_FE];

  reg [ZR_SMPS-1:0] fe_dc_en_s1;
  reg fe_shift_load_s3;
  reg [ZR_SMPS-1:0] fe_gs_sel_s7;
  reg [ZR_SKEW_W-1:0] fe_skew_x_next;
  reg [ZR_SKEW_W-1:0] fe_skew_y_next;
  reg [ZR_SKEW_W-1:0] fe_mu_old_next[0:ADC_LANES-1];
  reg [ZR_SKEW_W-1:0] fe_mu_new[0:ADC_LANES-1];
  reg fe_gs_load_s11;
  reg fe_gs_load_s12;
  reg fe_gs_clr_s12;
  reg fe_gs_frz_s12;
  reg [ZR_GS_BLK_W-1:0] fe_gs_blk_s12;
  reg [ZR_GS_STEP_W-1:0] fe_gs_step_s12;
  reg [ZR_GS_PWR_W-1:0] fe_gs_pwr_s12;
  reg [GS_COUNT_W-1:0] fe_gs_count_next;
  reg fe_gs_done_s12;
  reg [SAT_GROUP_W-1:0] fe_sat_grp[0:SAT_GROUPS-1];
  reg [ZR_FE_SAT_W-1:0] fe_sat_sum;

  wire [SMP_BUS_W-1:0] fe_y_s2[0:ADC_LANES-1];
  wire [SMP_BUS_W-1:0] fe_g_s4[0:ADC_LANES-1];
  wire [ZR_SMPS-1:0] fe_sat_s4[0:ADC_LANES-1];
  wire [SMP_BUS_W-1:0] fe_k_s7[0:ADC_LANES-1];
  wire [SMP_BUS_W-1:0] fe_out_s9[0:ADC_LANES-1];
  wire [ZR_POW_W-1:0] fe_pow_s6;
  wire [ADC_BUS_W-1:0] fe_adc[0:ADC_LANES-1];
  wire [ZR_GAIN_W-1:0] fe_gain_csr[0:ADC_LANES-1];
  wire [ADC_LANES*ZR_SMPS-1:0] fe_sat_flags_s4;
  wire [ADC_LANES*ZR_SMP_W-1:0] fe_est_s1;
  wire [ZR_GAIN_W-1:0] fe_gi_s7[0:1];
  wire [ZR_GAIN_W-1:0] fe_gq_s7[0:1];
  wire [CROSS_W-1:0] fe_cross_s7[0:1];

  // main switch point Q of the beat at each stage
  reg [REM_W-1:0] fe_q_rem_q;
  reg fe_q_pend_q;
  reg [REM_W-1:0] fe_q_rem_now;
  reg fe_q_pend_now;
  reg fe_qhit_q[1:SB_STAGES];
  reg [ZR_SOFF_W-1:0] fe_qoff_q[1:SB_STAGES];

  wire fe_qhit_s1 = fe_qhit_q[1];
  wire [ZR_SOFF_W-1:0] fe_qoff_s1 = fe_qoff_q[1];
  wire fe_qhit_s2 = fe_qhit_q[2];
  wire fe_qhit_s3 = fe_qhit_q[3];
  wire [ZR_SOFF_W-1:0] fe_qoff_s3 = fe_qoff_q[3];
  wire fe_qoff_zero_s3 = (fe_qoff_q[3] == {ZR_SOFF_W{1'b0}});
  wire fe_qhit_s4 = fe_qhit_q[4];
  wire fe_qoff_zero_s4 = (fe_qoff_q[4] == {ZR_SOFF_W{1'b0}});
  wire fe_qhit_s7 = fe_qhit_q[7];
  wire [ZR_SOFF_W-1:0] fe_qoff_s7 = fe_qoff_q[7];
  wire fe_qhit_s11 = fe_qhit_q[11];
  wire fe_qoff_zero_s11 = (fe_qoff_q[11] == {ZR_SOFF_W{1'b0}});
  wire fe_vld_s12 = fe_sb_q[12][ZR_SB_VLD];
  wire fe_qhit_s12 = fe_qhit_q[12];
  wire fe_qoff_zero_s12 = (fe_qoff_q[12] == {ZR_SOFF_W{1'b0}});


  assign fe_adc[0] = adc_xi;
  assign fe_adc[1] = adc_xq;
  assign fe_adc[2] = adc_yi;
  assign fe_adc[3] = adc_yq;
  assign fe_gain_csr[0] = csr_gain_xi;
  assign fe_gain_csr[1] = csr_gain_xq;
  assign fe_gain_csr[2] = csr_gain_yi;
  assign fe_gain_csr[3] = csr_gain_yq;

  // delay the sideband
  always @(posedge clk or negedge rst_n) begin : fe_sb_seq
    integer stage;
    if (!rst_n) begin
      for (stage = 1; stage <= SB_STAGES; stage = stage + 1) begin
        fe_sb_q[stage] <= {ZR_SB_W{1'b0}};
      end
    end else begin
      fe_sb_q[1] <= csr_sb;
      for (stage = 2; stage <= SB_STAGES; stage = stage + 1) begin
        fe_sb_q[stage] <= fe_sb_q[stage-1];
      end
    end
  end

  // find Q, ZR_DUAL_SPAN samples after the scmt sample
  always @* begin
    fe_q_pend_now = csr_sb[ZR_SB_SCMT] || fe_q_pend_q;
    if (csr_sb[ZR_SB_SCMT]) begin
      fe_q_rem_now = {{(REM_W - ZR_SOFF_W) {1'b0}}, csr_sb[ZR_SB_SOFF_LSB+:ZR_SOFF_W]} + DUAL_SPAN;
    end else begin
      fe_q_rem_now = fe_q_rem_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin : fe_q_rem_seq
    integer stage;
    if (!rst_n) begin
      fe_q_rem_q  <= {REM_W{1'b0}};
      fe_q_pend_q <= 1'b0;
      for (stage = 1; stage <= SB_STAGES; stage = stage + 1) begin
        fe_qhit_q[stage] <= 1'b0;
        fe_qoff_q[stage] <= {ZR_SOFF_W{1'b0}};
      end
    end else begin
      fe_q_rem_q   <= fe_q_rem_now - BEAT_SMPS;
      fe_q_pend_q  <= fe_q_pend_now && (fe_q_rem_now >= BEAT_SMPS);
      fe_qhit_q[1] <= fe_q_pend_now && (fe_q_rem_now < BEAT_SMPS);
      fe_qoff_q[1] <= fe_q_rem_now[ZR_SOFF_W-1:0];
      for (stage = 2; stage <= SB_STAGES; stage = stage + 1) begin
        fe_qhit_q[stage] <= fe_qhit_q[stage-1];
        fe_qoff_q[stage] <= fe_qoff_q[stage-1];
      end
    end
  end

  // switch dc_en at Q
  always @* begin : fe_dc_en_comb
    integer s;
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      if (fe_qhit_s1 && (s >= fe_qoff_s1)) begin
        fe_dc_en_s1[s] = csr_dc_en;
      end else begin
        fe_dc_en_s1[s] = fe_dc_en_act;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_dc_en_act <= ZR_RST_DC_EN[0];
    end else if (fe_qhit_s1) begin
      fe_dc_en_act <= csr_dc_en;
    end
  end

  // Switch dc_shift at the first beat from Q on, loading the register of
  // stage 4 a cycle ahead so that the shifter of zr_fe_dc starts from a
  // flip-flop. The shadow bank is locked from the arm, so csr_dc_shift is
  // the same in the cycle before the load as in the cycle of it.
  always @* begin
    fe_shift_load_s3 = (fe_qhit_s3 && fe_qoff_zero_s3) || (fe_qhit_s4 && !fe_qoff_zero_s4);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_dc_shift_s4 <= ZR_RST_DC_SHIFT[ZR_DC_SHIFT_W-1:0];
    end else if (fe_shift_load_s3) begin
      fe_dc_shift_s4 <= csr_dc_shift;
    end
  end

  // mark the new-setting samples of the gain and skew stages a stage ahead
  always @(posedge clk or negedge rst_n) begin : fe_new_seq
    integer s;
    if (!rst_n) begin
      fe_new_s2 <= {ZR_SMPS{1'b0}};
      fe_new_s4 <= {ZR_SMPS{1'b0}};
    end else begin
      for (s = 0; s < ZR_SMPS; s = s + 1) begin
        fe_new_s2[s] <= fe_qhit_s1 && (s >= fe_qoff_s1);
        fe_new_s4[s] <= fe_qhit_s3 && (s >= fe_qoff_s3);
      end
    end
  end

  // switch gs_en at Q
  always @* begin : fe_gs_sel_comb
    integer s;
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      if (fe_qhit_s7 && (s >= fe_qoff_s7)) begin
        fe_gs_sel_s7[s] = csr_gs_en;
      end else begin
        fe_gs_sel_s7[s] = fe_gs_en_act;
      end
    end
  end

  // Register the shadow gains and skews every cycle. The gain and skew
  // tiles take the new values from these flip-flops, which hold the shadow
  // of the cycle before the switch. That is the value at the switch, because
  // the bank is locked from the arm until the marker has left zr_dmap.
  always @(posedge clk or negedge rst_n) begin : fe_gain_new_seq
    integer lane;
    if (!rst_n) begin
      for (lane = 0; lane < ADC_LANES; lane = lane + 1) begin
        fe_gain_new[lane] <= ZR_RST_GAIN[ZR_GAIN_W-1:0];
      end
      fe_skew_x_new <= ZR_RST_SKEW[ZR_SKEW_W-1:0];
      fe_skew_y_new <= ZR_RST_SKEW[ZR_SKEW_W-1:0];
    end else begin
      for (lane = 0; lane < ADC_LANES; lane = lane + 1) begin
        fe_gain_new[lane] <= fe_gain_csr[lane];
      end
      fe_skew_x_new <= csr_skew_x;
      fe_skew_y_new <= csr_skew_y;
    end
  end

  // switch the sample-domain corrections as the marked beat passes
  always @* begin
    fe_skew_x_next = fe_qhit_s4 ? fe_skew_x_new : fe_skew_x_act;
    fe_skew_y_next = fe_qhit_s4 ? fe_skew_y_new : fe_skew_y_act;
  end

  always @(posedge clk or negedge rst_n) begin : fe_gain_act_seq
    integer lane;
    if (!rst_n) begin
      for (lane = 0; lane < ADC_LANES; lane = lane + 1) begin
        fe_gain_act[lane] <= ZR_RST_GAIN[ZR_GAIN_W-1:0];
      end
      fe_skew_x_act <= ZR_RST_SKEW[ZR_SKEW_W-1:0];
      fe_skew_y_act <= ZR_RST_SKEW[ZR_SKEW_W-1:0];
      fe_gs_en_act  <= ZR_RST_GS_EN[0];
    end else begin
      if (fe_qhit_s2) begin
        for (lane = 0; lane < ADC_LANES; lane = lane + 1) begin
          fe_gain_act[lane] <= fe_gain_new[lane];
        end
      end
      fe_skew_x_act <= fe_skew_x_next;
      fe_skew_y_act <= fe_skew_y_next;
      if (fe_qhit_s7) begin
        fe_gs_en_act <= csr_gs_en;
      end
    end
  end

  // split each skew into the delays of I and Q
  always @* begin
    fe_mu_old_next[0] = fe_skew_x_next[ZR_SKEW_W-1] ? -fe_skew_x_next : {ZR_SKEW_W{1'b0}};
    fe_mu_old_next[1] = fe_skew_x_next[ZR_SKEW_W-1] ? {ZR_SKEW_W{1'b0}} : fe_skew_x_next;
    fe_mu_old_next[2] = fe_skew_y_next[ZR_SKEW_W-1] ? -fe_skew_y_next : {ZR_SKEW_W{1'b0}};
    fe_mu_old_next[3] = fe_skew_y_next[ZR_SKEW_W-1] ? {ZR_SKEW_W{1'b0}} : fe_skew_y_next;
    fe_mu_new[0] = csr_skew_x[ZR_SKEW_W-1] ? -csr_skew_x : {ZR_SKEW_W{1'b0}};
    fe_mu_new[1] = csr_skew_x[ZR_SKEW_W-1] ? {ZR_SKEW_W{1'b0}} : csr_skew_x;
    fe_mu_new[2] = csr_skew_y[ZR_SKEW_W-1] ? -csr_skew_y : {ZR_SKEW_W{1'b0}};
    fe_mu_new[3] = csr_skew_y[ZR_SKEW_W-1] ? {ZR_SKEW_W{1'b0}} : csr_skew_y;
  end

  // Register the delays of the next beat, so that the coefficient tables of
  // zr_fe_skew start from flip-flops. The new delays come from the shadow
  // of the same cycle as fe_skew_x_new.
  always @(posedge clk or negedge rst_n) begin : fe_mu_old_seq
    integer lane;
    if (!rst_n) begin
      for (lane = 0; lane < ADC_LANES; lane = lane + 1) begin
        fe_mu_old_s4[lane] <= {ZR_SKEW_W{1'b0}};
        fe_mu_new_s4[lane] <= {ZR_SKEW_W{1'b0}};
      end
    end else begin
      for (lane = 0; lane < ADC_LANES; lane = lane + 1) begin
        fe_mu_old_s4[lane] <= fe_mu_old_next[lane];
        fe_mu_new_s4[lane] <= fe_mu_new[lane];
      end
    end
  end

  // remove DC, apply the gain and the skew per lane
  genvar k;
  generate
    for (k = 0; k < ADC_LANES; k = k + 1) begin : g_lane
      zr_fe_dc u_dc (
          .clk        (clk),
          .rst_n      (rst_n),
          .adc_lane   (fe_adc[k]),
          .dc_en_s1   (fe_dc_en_s1),
          .dc_shift_s4(fe_dc_shift_s4),
          .vld_s5     (fe_sb_q[5][ZR_SB_VLD]),
          .dc_y_s2    (fe_y_s2[k]),
          .dc_est_s1  (fe_est_s1[ZR_SMP_W*k+:ZR_SMP_W])
      );

      zr_fe_gain u_gain (
          .clk        (clk),
          .gain_y_s2  (fe_y_s2[k]),
          .gain_old   (fe_gain_act[k]),
          .gain_new   (fe_gain_new[k]),
          .gain_sel_s2(fe_new_s2),
          .gain_g_s4  (fe_g_s4[k]),
          .gain_sat_s4(fe_sat_s4[k])
      );

      zr_fe_skew u_skew (
          .clk           (clk),
          .skew_g_s4     (fe_g_s4[k]),
          .skew_vld_s4   (fe_sb_q[4][ZR_SB_VLD]),
          .skew_vld_s5   (fe_sb_q[5][ZR_SB_VLD]),
          .skew_mu_old_s4(fe_mu_old_s4[k]),
          .skew_mu_new_s4(fe_mu_new_s4[k]),
          .skew_sel_s4   (fe_new_s4),
          .skew_k_s7     (fe_k_s7[k])
      );

      assign fe_sat_flags_s4[ZR_SMPS*k+:ZR_SMPS] = fe_sat_s4[k];
    end
  endgenerate

  // switch the Gram-Schmidt loop settings at the first beat from Q on
  always @* begin
    fe_gs_load_s12 = fe_gs_pend || (fe_qhit_s12 && fe_qoff_zero_s12);
    fe_gs_frz_s12 = fe_gs_load_s12 ? csr_gs_frz : fe_gs_frz_act;
    fe_gs_blk_s12 = fe_gs_load_s12 ? csr_gs_blk : fe_gs_blk_act;
    fe_gs_step_s12 = fe_gs_load_s12 ? csr_gs_step : fe_gs_step_act;
    fe_gs_pwr_s12 = fe_gs_load_s12 ? csr_gs_pwr : fe_gs_pwr_act;
    fe_gs_count_next = (fe_gs_load_s12 ? {GS_COUNT_W{1'b0}} : fe_gs_count_q)
        + {{(GS_COUNT_W - 1) {1'b0}}, fe_vld_s12};
    fe_gs_done_s12 = fe_vld_s12
        && (fe_gs_count_next == ({{(GS_COUNT_W - 1) {1'b0}}, 1'b1} << fe_gs_blk_s12));
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_gs_pend       <= 1'b0;
      fe_gs_frz_act    <= ZR_RST_GS_FRZ[0];
      fe_gs_blk_act    <= ZR_RST_GS_BLK[ZR_GS_BLK_W-1:0];
      fe_gs_step_act   <= ZR_RST_GS_STEP[ZR_GS_STEP_W-1:0];
      fe_gs_pwr_act    <= ZR_RST_GS_PWR[ZR_GS_PWR_W-1:0];
      fe_gs_count_q    <= {GS_COUNT_W{1'b0}};
      fe_gs_done_s13   <= 1'b0;
      fe_gs_frz_s13    <= 1'b0;
      fe_gs_target_s13 <= {GS_ACC_W{1'b0}};
      fe_gs_upd_s14    <= 1'b0;
    end else begin
      fe_gs_pend <= fe_qhit_s12 && !fe_qoff_zero_s12;
      fe_gs_frz_act <= fe_gs_frz_s12;
      fe_gs_blk_act <= fe_gs_blk_s12;
      fe_gs_step_act <= fe_gs_step_s12;
      fe_gs_pwr_act <= fe_gs_pwr_s12;
      fe_gs_count_q <= fe_gs_done_s12 ? {GS_COUNT_W{1'b0}} : fe_gs_count_next;
      fe_gs_done_s13 <= fe_gs_done_s12;
      fe_gs_frz_s13 <= fe_gs_frz_s12;
      fe_gs_target_s13 <= {{(GS_ACC_W - GS_TARGET_W) {1'b0}}, fe_gs_pwr_s12, 8'd0}
          * GS_SMPS << fe_gs_blk_s12;
      fe_gs_upd_s14 <= fe_gs_done_s13 && !fe_gs_frz_s13;
    end
  end

  // Register the accumulator clear and the shift of zr_fe_gs a stage ahead,
  // on the same terms as fe_gs_load_s12. The clear takes most of the cycle
  // inside zr_fe_gs, so it must arrive straight from a flip-flop. The shift
  // loads the shadow of the cycle before the switch, which is locked.
  always @* begin
    fe_gs_load_s11 = (fe_qhit_s12 && !fe_qoff_zero_s12) || (fe_qhit_s11 && fe_qoff_zero_s11);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_gs_clr_s12 <= 1'b0;
      fe_gs_shift_s12 <= {1'b0, ZR_RST_GS_BLK[ZR_GS_BLK_W-1:0]}
          + {1'b0, ZR_RST_GS_STEP[ZR_GS_STEP_W-1:0]};
    end else begin
      fe_gs_clr_s12 <= fe_gs_load_s11;
      if (fe_gs_load_s11) begin
        fe_gs_shift_s12 <= {1'b0, csr_gs_blk} + {1'b0, csr_gs_step};
      end
    end
  end

  // orthogonalize and normalize each polarization
  zr_fe_gs u_gs_x (
      .clk          (clk),
      .rst_n        (rst_n),
      .gs_a_s7      (fe_k_s7[0]),
      .gs_b_s7      (fe_k_s7[1]),
      .gs_sel_s7    (fe_gs_sel_s7),
      .gs_vld_s12   (fe_vld_s12),
      .gs_clr_s12   (fe_gs_clr_s12),
      .gs_done_s12  (fe_gs_done_s12),
      .gs_done_s13  (fe_gs_done_s13),
      .gs_shift_s12 (fe_gs_shift_s12),
      .gs_target_s13(fe_gs_target_s13),
      .gs_upd_s14   (fe_gs_upd_s14),
      .gs_i_s9      (fe_out_s9[0]),
      .gs_q_s9      (fe_out_s9[1]),
      .gs_gi_s7     (fe_gi_s7[0]),
      .gs_gq_s7     (fe_gq_s7[0]),
      .gs_cross_s7  (fe_cross_s7[0])
  );

  zr_fe_gs u_gs_y (
      .clk          (clk),
      .rst_n        (rst_n),
      .gs_a_s7      (fe_k_s7[2]),
      .gs_b_s7      (fe_k_s7[3]),
      .gs_sel_s7    (fe_gs_sel_s7),
      .gs_vld_s12   (fe_vld_s12),
      .gs_clr_s12   (fe_gs_clr_s12),
      .gs_done_s12  (fe_gs_done_s12),
      .gs_done_s13  (fe_gs_done_s13),
      .gs_shift_s12 (fe_gs_shift_s12),
      .gs_target_s13(fe_gs_target_s13),
      .gs_upd_s14   (fe_gs_upd_s14),
      .gs_i_s9      (fe_out_s9[2]),
      .gs_q_s9      (fe_out_s9[3]),
      .gs_gi_s7     (fe_gi_s7[1]),
      .gs_gq_s7     (fe_gq_s7[1]),
      .gs_cross_s7  (fe_cross_s7[1])
  );

  // compute the samples after P under the new settings
  zr_fe_dual u_dual (
      .clk            (clk),
      .rst_n          (rst_n),
      .adc_xi         (adc_xi),
      .adc_xq         (adc_xq),
      .adc_yi         (adc_yi),
      .adc_yq         (adc_yq),
      .csr_sb         (csr_sb),
      .csr_dc_en      (csr_dc_en),
      .csr_gain_xi    (csr_gain_xi),
      .csr_gain_xq    (csr_gain_xq),
      .csr_gain_yi    (csr_gain_yi),
      .csr_gain_yq    (csr_gain_yq),
      .csr_skew_x     (csr_skew_x),
      .csr_skew_y     (csr_skew_y),
      .csr_gs_en      (csr_gs_en),
      .dual_est_s1    (fe_est_s1),
      .dual_gi_x_s7   (fe_gi_s7[0]),
      .dual_gq_x_s7   (fe_gq_s7[0]),
      .dual_cross_x_s7(fe_cross_s7[0]),
      .dual_gi_y_s7   (fe_gi_s7[1]),
      .dual_gq_y_s7   (fe_gq_s7[1]),
      .dual_cross_y_s7(fe_cross_s7[1]),
      .fe_dual_xi     (fe_dual_xi),
      .fe_dual_xq     (fe_dual_xq),
      .fe_dual_yi     (fe_dual_yi),
      .fe_dual_yq     (fe_dual_yq)
  );

  // measure the beat power
  zr_fe_pow u_pow (
      .clk      (clk),
      .rst_n    (rst_n),
      .pow_xi_s2(fe_y_s2[0]),
      .pow_xq_s2(fe_y_s2[1]),
      .pow_yi_s2(fe_y_s2[2]),
      .pow_yq_s2(fe_y_s2[3]),
      .vld_s5   (fe_sb_q[5][ZR_SB_VLD]),
      .pow_s6   (fe_pow_s6)
  );

  always @(posedge clk or negedge rst_n) begin : fe_pow_seq
    integer stage;
    if (!rst_n) begin
      for (stage = 1; stage <= POW_STAGES; stage = stage + 1) begin
        fe_pow_q[stage] <= {ZR_POW_W{1'b0}};
      end
    end else begin
      fe_pow_q[1] <= fe_pow_s6;
      for (stage = 2; stage <= POW_STAGES; stage = stage + 1) begin
        fe_pow_q[stage] <= fe_pow_q[stage-1];
      end
    end
  end

  // count the saturated gain samples
  always @* begin : fe_sat_grp_comb
    integer s;
    integer g;
    for (g = 0; g < SAT_GROUPS; g = g + 1) begin
      fe_sat_grp[g] = {SAT_GROUP_W{1'b0}};
      for (s = SAT_GROUP * g; s < SAT_GROUP * g + SAT_GROUP; s = s + 1) begin
        if (s < ADC_LANES * ZR_SMPS) begin
          fe_sat_grp[g] = fe_sat_grp[g] + {{(SAT_GROUP_W - 1) {1'b0}}, fe_sat_flags_s4[s]};
        end
      end
    end
    fe_sat_sum = {ZR_FE_SAT_W{1'b0}};
    for (g = 0; g < SAT_GROUPS; g = g + 1) begin
      fe_sat_sum = fe_sat_sum + {{(ZR_FE_SAT_W - SAT_GROUP_W) {1'b0}}, fe_sat_grp_s5[g]};
    end
  end

  always @(posedge clk or negedge rst_n) begin : fe_sat_grp_seq
    integer stage;
    integer g;
    if (!rst_n) begin
      for (g = 0; g < SAT_GROUPS; g = g + 1) begin
        fe_sat_grp_s5[g] <= {SAT_GROUP_W{1'b0}};
      end
      for (stage = 6; stage <= ZR_LAT_FE; stage = stage + 1) begin
        fe_sat_q[stage] <= {ZR_FE_SAT_W{1'b0}};
      end
    end else begin
      for (g = 0; g < SAT_GROUPS; g = g + 1) begin
        fe_sat_grp_s5[g] <= fe_sb_q[4][ZR_SB_VLD] ? fe_sat_grp[g] : {SAT_GROUP_W{1'b0}};
      end
      fe_sat_q[6] <= fe_sat_sum;
      for (stage = 7; stage <= ZR_LAT_FE; stage = stage + 1) begin
        fe_sat_q[stage] <= fe_sat_q[stage-1];
      end
    end
  end

  assign fe_xi  = fe_out_s9[0];
  assign fe_xq  = fe_out_s9[1];
  assign fe_yi  = fe_out_s9[2];
  assign fe_yq  = fe_out_s9[3];
  assign fe_sb  = fe_sb_q[ZR_LAT_FE];
  assign fe_pow = fe_pow_q[POW_STAGES];
  assign fe_sat = fe_sat_q[ZR_LAT_FE];

endmodule
