// Phase unwrap and slip detection

module zr_cpr_unwrap #(
    parameter integer GROUPS = 1,
    parameter integer REF_SHIFT = 5,
    parameter integer RATE_SHIFT = 7,
    parameter integer SLIP_HOLD = 64
) (
    clk,
    rst_n,
    unwrap_phase,
    unwrap_vld,
    unwrap_reacq,
    unwrap_thr,
    unwrap_theta,
    unwrap_slip_cnt,
    unwrap_slip_group
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer POLS = 2;
  localparam integer TEST_W = 5;
  localparam integer QUAD_W = 2;
  localparam integer SHIFTS = 4;
  localparam integer THETA_W = TEST_W + QUAD_W;
  localparam integer DELTA_W = TEST_W + 1;
  localparam integer SIZE_W = THETA_W + 1;
  localparam integer REF_W = THETA_W + REF_SHIFT;
  localparam integer RATE_W = 20;
  localparam integer ADVANCE_W = RATE_W + 4;
  localparam integer COUNT_W = 8;
  localparam integer GROUP_W = 4;
  localparam integer HOLD_W = 7;
  localparam [HOLD_W-1:0] HOLD_FULL = SLIP_HOLD[HOLD_W-1:0];
  localparam [HOLD_W-1:0] HOLD_AFTER_BEAT = GROUPS[HOLD_W-1:0];
  localparam signed [DELTA_W-1:0] DELTA_UP = 16;
  localparam signed [DELTA_W-1:0] DELTA_DOWN = -17;
  localparam [THETA_W-1:0] QUARTER = 1 << TEST_W;
  localparam [REF_SHIFT-1:0] REF_ZERO = {REF_SHIFT{1'b0}};
  localparam signed [ADVANCE_W-1:0] RATE_GAIN = GROUPS[ADVANCE_W-1:0];
  localparam integer LINKS_W = POLS * GROUPS * SHIFTS * QUAD_W;
  localparam integer LEVELS = (GROUPS > 8) ? 4 : (GROUPS > 4) ? 3
      : (GROUPS > 2) ? 2 : (GROUPS > 1) ? 1 : 0;

  input wire clk;
  input wire rst_n;
  input wire [POLS*GROUPS*TEST_W-1:0] unwrap_phase;
  input wire unwrap_vld;
  input wire unwrap_reacq;
  input wire [GROUPS*ZR_SLIP_THR_W-1:0] unwrap_thr;
  output wire [POLS*GROUPS*THETA_W-1:0] unwrap_theta;
  output reg [COUNT_W-1:0] unwrap_slip_cnt;
  output reg [GROUP_W-1:0] unwrap_slip_group;

  reg [TEST_W-1:0] last_q[0:POLS-1];
  reg [QUAD_W-1:0] quad_q[0:POLS-1];
  reg [QUAD_W-1:0] shift_q[0:POLS-1];
  reg [REF_W-1:0] ref_q[0:POLS-1];
  reg [RATE_W-1:0] rate_q[0:POLS-1];
  reg [THETA_W-1:0] ref_round_q[0:POLS-1];
  reg first_q[0:POLS-1];
  reg pend_q;
  reg [THETA_W-1:0] resid_q[0:POLS*GROUPS-1];
  reg [POLS*GROUPS-1:0] slip_q;
  reg slip_vld_q;
  reg [POLS-1:0] slip_head_q;
  reg [HOLD_W-1:0] hold_q[0:POLS-1];
  reg [THETA_W-1:0] theta_q[0:POLS*GROUPS-1];
  reg head_q[0:POLS-1];
  reg vld_q;
  reg [GROUPS*ZR_SLIP_THR_W-1:0] thr_q;
  reg [ZR_SLIP_THR_W-1:0] group_thr;

  reg head[0:POLS-1];
  reg [QUAD_W-1:0] quad_next[0:POLS-1];
  reg [QUAD_W-1:0] shift_next[0:POLS-1];
  reg [THETA_W-1:0] ref_phase[0:POLS-1];
  wire [LINKS_W-1:0] chain;
  reg [THETA_W-1:0] value;
  reg [COUNT_W-1:0] slip_count;
  reg [GROUP_W-1:0] slip_last;
  reg [HOLD_W-1:0] hold_start[0:POLS-1];
  reg [HOLD_W-1:0] hold_next[0:POLS-1];
  reg [HOLD_W:0] hold_sum;
  reg [POLS*GROUPS-1:0] counted;
  reg stepped;
  reg [GROUP_W-1:0] step_last;
  reg [QUAD_W-1:0] start[0:POLS-1];
  reg [QUAD_W-1:0] entry_shift;
  reg [QUAD_W-1:0] exit_shift;
  reg [REF_W-1:0] ref_next[0:POLS-1];
  reg [THETA_W-1:0] theta[0:POLS*GROUPS-1];
  reg [THETA_W-1:0] base[0:POLS*GROUPS-1];
  reg [THETA_W-1:0] dev[0:POLS*GROUPS-1][0:SHIFTS-1];
  reg [QUAD_W-1:0] step_to[0:POLS*GROUPS*SHIFTS-1];
  reg far[0:POLS*GROUPS-1][0:SHIFTS-1];
  reg [THETA_W-1:0] resid[0:POLS*GROUPS-1];
  reg slip[0:POLS*GROUPS-1];
  reg [TEST_W-1:0] previous;
  reg [TEST_W-1:0] estimate;
  reg signed [DELTA_W-1:0] delta;
  reg [SIZE_W-1:0] size;
  reg [REF_W-1:0] sum[0:POLS-1];
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [ADVANCE_W-1:0] advance[0:POLS-1];
  /* verilator lint_on UNUSEDSIGNAL */
  integer g;
  genvar gk;
  genvar gl;
  genvar gg;
  genvar gs;

  // unwrap the quadrant from group to group
  always @(*) begin : unwrap_comb
    integer p;
    integer n;
    delta = {DELTA_W{1'b0}};
    previous = {TEST_W{1'b0}};
    estimate = {TEST_W{1'b0}};
    for (p = 0; p < POLS; p = p + 1) begin
      head[p] = first_q[p] || unwrap_reacq;
      quad_next[p] = head[p] ? {QUAD_W{1'b0}} : quad_q[p];
      for (n = 0; n < GROUPS; n = n + 1) begin
        estimate = unwrap_phase[(p*GROUPS+n)*TEST_W+:TEST_W];
        previous = (n == 0) ? last_q[p] : unwrap_phase[(p*GROUPS+n-1)*TEST_W+:TEST_W];
        if (!(head[p] && n == 0)) begin
          delta = $signed({1'b0, estimate}) - $signed({1'b0, previous});
          if (delta >= DELTA_UP) begin
            quad_next[p] = quad_next[p] - 2'd1;
          end else if (delta <= DELTA_DOWN) begin
            quad_next[p] = quad_next[p] + 2'd1;
          end
        end
        theta[p*GROUPS+n] = {quad_next[p], estimate};
      end
    end
  end

  // find, for each shift of the reference, whether a group leaves it
  always @(*) begin : step_comb
    integer p;
    integer n;
    integer k;
    size = {SIZE_W{1'b0}};
    value = {THETA_W{1'b0}};
    group_thr = {ZR_SLIP_THR_W{1'b0}};
    for (p = 0; p < POLS; p = p + 1) begin
      ref_phase[p] = head_q[p] ? theta_q[p*GROUPS] : ref_round_q[p];
      for (n = 0; n < GROUPS; n = n + 1) begin
        group_thr = thr_q[n*ZR_SLIP_THR_W+:ZR_SLIP_THR_W];
        base[p*GROUPS+n] = theta_q[p*GROUPS+n] - ref_phase[p];
        for (k = 0; k < SHIFTS; k = k + 1) begin
          value = base[p*GROUPS+n] - {k[QUAD_W-1:0], {TEST_W{1'b0}}};
          size = value[THETA_W-1] ? {-value, 1'b0} : {value, 1'b0};
          dev[p*GROUPS+n][k] = value;
          far[p*GROUPS+n][k] = {1'b0, size} >= {{(SIZE_W + 1 - ZR_SLIP_THR_W) {1'b0}}, group_thr};
          if ({1'b0, size} < {{(SIZE_W + 1 - ZR_SLIP_THR_W) {1'b0}}, group_thr}
              || (head_q[p] && n == 0)) begin
            step_to[(p*GROUPS+n)*SHIFTS+k] = k[QUAD_W-1:0];
          end else if (value[THETA_W-1]) begin
            step_to[(p*GROUPS+n)*SHIFTS+k] = k[QUAD_W-1:0] - 2'd1;
          end else begin
            step_to[(p*GROUPS+n)*SHIFTS+k] = k[QUAD_W-1:0] + 2'd1;
          end
        end
      end
    end
  end

  // Compose the steps of the groups as a parallel prefix, so the shift
  // reaches the last of 13 groups through four levels of muxes.
  generate
    for (gl = 0; gl <= LEVELS; gl = gl + 1) begin : g_level
      wire [LINKS_W-1:0] links;
      for (gg = 0; gg < POLS * GROUPS; gg = gg + 1) begin : g_group
        for (gs = 0; gs < SHIFTS; gs = gs + 1) begin : g_shift
          localparam integer SPAN = (gl == 0) ? 0 : (1 << (gl - 1));
          if (gl == 0) begin : g_step
            assign links[(gg*SHIFTS+gs)*QUAD_W+:QUAD_W] = step_to[gg*SHIFTS+gs];
          end else if (gg % GROUPS >= SPAN) begin : g_join
            wire [QUAD_W-1:0] inner;
            assign inner = g_level[gl-1].links[((gg-SPAN)*SHIFTS+gs)*QUAD_W+:QUAD_W];
            assign links[(gg*SHIFTS+gs)*QUAD_W+:QUAD_W] =
                g_level[gl-1].links[(gg*SHIFTS+{30'd0, inner})*QUAD_W+:QUAD_W];
          end else begin : g_pass
            assign links[(gg*SHIFTS+gs)*QUAD_W+:QUAD_W] =
                g_level[gl-1].links[(gg*SHIFTS+gs)*QUAD_W+:QUAD_W];
          end
        end
      end
    end
  endgenerate

  assign chain = g_level[LEVELS].links;

  // take the shift before and after each group, and keep what is left after each slip
  always @(*) begin : entry_shift_comb
    integer p;
    integer n;
    entry_shift = {QUAD_W{1'b0}};
    exit_shift  = {QUAD_W{1'b0}};
    for (p = 0; p < POLS; p = p + 1) begin
      start[p] = head_q[p] ? {QUAD_W{1'b0}} : shift_q[p];
      for (n = 0; n < GROUPS; n = n + 1) begin
        g = p * GROUPS + n;
        if (n == 0) begin
          entry_shift = start[p];
        end else begin
          entry_shift = chain[((g-1)*SHIFTS+{30'd0, start[p]})*QUAD_W+:QUAD_W];
        end
        exit_shift = chain[(g*SHIFTS+{30'd0, start[p]})*QUAD_W+:QUAD_W];
        slip[g] = vld_q && !(head_q[p] && n == 0) && far[g][entry_shift];
        resid[g] = dev[g][exit_shift];
      end
      shift_next[p] = exit_shift;
    end
  end

  // Register the steps and count them behind the register, so that the
  // count and the search for the last group leave the compare cycle.
  always @(posedge clk or negedge rst_n) begin : slip_seq
    integer p;
    integer k;
    if (!rst_n) begin
      slip_q      <= {(POLS * GROUPS) {1'b0}};
      slip_vld_q  <= 1'b0;
      slip_head_q <= {POLS{1'b0}};
    end else begin
      for (k = 0; k < POLS * GROUPS; k = k + 1) begin
        slip_q[k] <= slip[k];
      end
      slip_vld_q <= vld_q;
      for (p = 0; p < POLS; p = p + 1) begin
        slip_head_q[p] <= head_q[p];
      end
    end
  end

  // Count only the first step of an event, the one that comes at least
  // SLIP_HOLD groups after the step before. SLIP_HOLD exceeds the groups of
  // a beat, so only the first step of a beat can count.
  always @(*) begin : hold_sum_comb
    integer p;
    integer n;
    hold_sum = {(HOLD_W + 1) {1'b0}};
    for (p = 0; p < POLS; p = p + 1) begin
      hold_start[p] = slip_head_q[p] ? HOLD_FULL : hold_q[p];
      stepped = 1'b0;
      step_last = {GROUP_W{1'b0}};
      for (n = 0; n < GROUPS; n = n + 1) begin
        hold_sum = {1'b0, hold_start[p]} + n[HOLD_W:0] + 1'b1;
        counted[p*GROUPS+n] = slip_q[p*GROUPS+n] && !stepped && (hold_sum >= {1'b0, HOLD_FULL});
        if (slip_q[p*GROUPS+n]) begin
          stepped   = 1'b1;
          step_last = n[GROUP_W-1:0];
        end
      end
      hold_sum = {1'b0, hold_start[p]} + {1'b0, HOLD_AFTER_BEAT};
      if (!slip_vld_q) begin
        hold_next[p] = hold_q[p];
      end else if (stepped) begin
        hold_next[p] = HOLD_AFTER_BEAT - {{(HOLD_W - GROUP_W) {1'b0}}, step_last} - 1'b1;
      end else if (hold_sum >= {1'b0, HOLD_FULL}) begin
        hold_next[p] = HOLD_FULL;
      end else begin
        hold_next[p] = hold_sum[HOLD_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : hold_seq
    integer p;
    if (!rst_n) begin
      for (p = 0; p < POLS; p = p + 1) begin
        hold_q[p] <= HOLD_FULL;
      end
    end else begin
      for (p = 0; p < POLS; p = p + 1) begin
        hold_q[p] <= hold_next[p];
      end
    end
  end

  // count the slips and find the last group that counted one
  always @(*) begin : slip_count_comb
    integer p;
    integer n;
    slip_count = {COUNT_W{1'b0}};
    slip_last  = {GROUP_W{1'b0}};
    for (n = 0; n < GROUPS; n = n + 1) begin
      for (p = 0; p < POLS; p = p + 1) begin
        if (counted[p*GROUPS+n]) begin
          slip_count = slip_count + 1'b1;
          slip_last  = n[GROUP_W-1:0];
        end
      end
    end
    unwrap_slip_cnt   = slip_count;
    unwrap_slip_group = slip_last;
  end

  // keep the unwrap state of valid beats
  always @(posedge clk or negedge rst_n) begin : vld_seq
    integer p;
    if (!rst_n) begin
      vld_q  <= 1'b0;
      pend_q <= 1'b0;
      thr_q  <= {GROUPS{ZR_RST_SLIP_THR[ZR_SLIP_THR_W-1:0]}};
      for (p = 0; p < POLS; p = p + 1) begin
        last_q[p]  <= {TEST_W{1'b0}};
        quad_q[p]  <= {QUAD_W{1'b0}};
        shift_q[p] <= {QUAD_W{1'b0}};
        head_q[p]  <= 1'b0;
        first_q[p] <= 1'b1;
      end
    end else begin
      vld_q  <= unwrap_vld;
      pend_q <= vld_q;
      thr_q  <= unwrap_thr;
      for (p = 0; p < POLS; p = p + 1) begin
        head_q[p] <= head[p];
        if (unwrap_vld) begin
          last_q[p]  <= unwrap_phase[(p*GROUPS+GROUPS-1)*TEST_W+:TEST_W];
          quad_q[p]  <= quad_next[p];
          first_q[p] <= 1'b0;
        end else if (unwrap_reacq) begin
          first_q[p] <= 1'b1;
        end
        if (vld_q) begin
          shift_q[p] <= shift_next[p];
        end
      end
    end
  end

  // hand the unwrapped phase to the slip stage
  always @(posedge clk) begin : theta_seq
    integer k;
    for (k = 0; k < POLS * GROUPS; k = k + 1) begin
      theta_q[k] <= theta[k];
      resid_q[k] <= resid[k];
    end
  end

  // Pull the reference and its rate by the groups of the previous beat. This
  // runs a cycle behind the slip stage, so each beat sees the reference
  // without the beat just entry_shift it, which keeps the sum out of that stage.
  always @(*) begin : ref_sum_comb
    integer p;
    integer n;
    for (p = 0; p < POLS; p = p + 1) begin
      sum[p] = {REF_W{1'b0}};
      for (n = 0; n < GROUPS; n = n + 1) begin
        sum[p] = sum[p] + {{(REF_W - THETA_W) {resid_q[p*GROUPS+n][THETA_W-1]}},
            resid_q[p*GROUPS+n]};
      end
      advance[p]  = $signed({{(ADVANCE_W - RATE_W) {rate_q[p][RATE_W-1]}}, rate_q[p]}) * RATE_GAIN;
      advance[p]  = advance[p] >>> RATE_SHIFT;
      ref_next[p] = ref_q[p] + advance[p][REF_W-1:0] + sum[p];
    end
  end

  always @(posedge clk or negedge rst_n) begin : ref_seq
    integer p;
    if (!rst_n) begin
      for (p = 0; p < POLS; p = p + 1) begin
        ref_q[p] <= {REF_W{1'b0}};
        ref_round_q[p] <= {THETA_W{1'b0}};
        rate_q[p] <= {RATE_W{1'b0}};
      end
    end else begin
      for (p = 0; p < POLS; p = p + 1) begin
        if (vld_q && head_q[p]) begin
          ref_q[p] <= {theta_q[p*GROUPS], REF_ZERO};
          ref_round_q[p] <= theta_q[p*GROUPS];
          rate_q[p] <= {RATE_W{1'b0}};
        end else if (pend_q) begin
          ref_q[p] <= ref_next[p];
          ref_round_q[p] <= ref_next[p][REF_W-1:REF_SHIFT]
              + {{(THETA_W - 1) {1'b0}}, ref_next[p][REF_SHIFT-1]};
          rate_q[p] <= rate_q[p] + {{(RATE_W - REF_W) {sum[p][REF_W-1]}}, sum[p]};
        end
      end
    end
  end

  generate
    for (gk = 0; gk < POLS * GROUPS; gk = gk + 1) begin : g_theta
      assign unwrap_theta[gk*THETA_W+:THETA_W] = theta_q[gk];
    end
  endgenerate

endmodule
