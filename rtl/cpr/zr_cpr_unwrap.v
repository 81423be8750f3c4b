// Phase unwrap and slip detection

module zr_cpr_unwrap #(
    parameter integer GROUPS = 1,
    parameter integer REF_SHIFT = 5,
    parameter integer RATE_SHIFT = 7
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
  localparam signed [DELTA_W-1:0] DELTA_UP = 16;
  localparam signed [DELTA_W-1:0] DELTA_DOWN = -17;
  localparam [THETA_W-1:0] QUARTER = 1 << TEST_W;
  localparam [REF_SHIFT-1:0] REF_ZERO = {REF_SHIFT{1'b0}};
  localparam signed [ADVANCE_W-1:0] RATE_GAIN = GROUPS[ADVANCE_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [POLS*GROUPS*TEST_W-1:0] unwrap_phase;
  input wire unwrap_vld;
  input wire unwrap_reacq;
  input wire [ZR_SLIP_THR_W-1:0] unwrap_thr;
  output wire [POLS*GROUPS*THETA_W-1:0] unwrap_theta;
  output reg [COUNT_W-1:0] unwrap_slip_cnt;
  output reg [GROUP_W-1:0] unwrap_slip_group;

  reg [TEST_W-1:0] last_q[0:POLS-1];
  reg [QUAD_W-1:0] quad_q[0:POLS-1];
  reg [QUAD_W-1:0] shift_q[0:POLS-1];
  reg [REF_W-1:0] ref_q[0:POLS-1];
  reg [RATE_W-1:0] rate_q[0:POLS-1];
  reg first_q[0:POLS-1];
  reg pend_q;
  reg [THETA_W-1:0] resid_q[0:POLS*GROUPS-1];

  reg head[0:POLS-1];
  reg [QUAD_W-1:0] quad_next[0:POLS-1];
  reg [QUAD_W-1:0] shift_next[0:POLS-1];
  reg [THETA_W-1:0] ref_phase[0:POLS-1];
  reg [THETA_W-1:0] theta[0:POLS*GROUPS-1];
  reg [THETA_W-1:0] base[0:POLS*GROUPS-1];
  reg [THETA_W-1:0] dev[0:POLS*GROUPS-1][0:SHIFTS-1];
  reg [QUAD_W-1:0] step_to[0:POLS*GROUPS-1][0:SHIFTS-1];
  reg far[0:POLS*GROUPS-1][0:SHIFTS-1];
  reg [THETA_W-1:0] resid[0:POLS*GROUPS-1];
  reg slip[0:POLS*GROUPS-1];
  reg [REF_W-1:0] ref_start;
  reg [TEST_W-1:0] previous;
  reg [TEST_W-1:0] estimate;
  reg signed [DELTA_W-1:0] delta;
  reg [QUAD_W-1:0] state;
  reg [SIZE_W-1:0] size;
  reg [REF_W-1:0] sum[0:POLS-1];
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [ADVANCE_W-1:0] advance[0:POLS-1];
  /* verilator lint_on UNUSEDSIGNAL */
  integer p;
  integer n;
  integer k;
  genvar gk;

  // unwrap the quadrant from group to group
  always @(*) begin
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
  always @(*) begin
    ref_start = {REF_W{1'b0}};
    size = {SIZE_W{1'b0}};
    for (p = 0; p < POLS; p = p + 1) begin
      ref_start = head[p] ? {{QUAD_W{1'b0}}, unwrap_phase[p*GROUPS*TEST_W+:TEST_W], REF_ZERO}
          : ref_q[p];
      ref_phase[p] = ref_start[REF_W-1:REF_SHIFT]
          + {{(THETA_W - 1) {1'b0}}, ref_start[REF_SHIFT-1]};
      for (n = 0; n < GROUPS; n = n + 1) begin
        base[p*GROUPS+n] = theta[p*GROUPS+n] - ref_phase[p];
        for (k = 0; k < SHIFTS; k = k + 1) begin
          dev[p*GROUPS+n][k] = base[p*GROUPS+n] - {k[QUAD_W-1:0], {TEST_W{1'b0}}};
          size = dev[p*GROUPS+n][k][THETA_W-1] ? {-dev[p*GROUPS+n][k], 1'b0}
              : {dev[p*GROUPS+n][k], 1'b0};
          far[p*GROUPS+n][k] = {1'b0, size} >= {{(SIZE_W + 1 - ZR_SLIP_THR_W) {1'b0}}, unwrap_thr};
          if (!far[p*GROUPS+n][k]) begin
            step_to[p*GROUPS+n][k] = k[QUAD_W-1:0];
          end else if (dev[p*GROUPS+n][k][THETA_W-1]) begin
            step_to[p*GROUPS+n][k] = k[QUAD_W-1:0] - 2'd1;
          end else begin
            step_to[p*GROUPS+n][k] = k[QUAD_W-1:0] + 2'd1;
          end
        end
      end
    end
  end

  // walk the shift through the groups and keep what is left after each slip
  always @(*) begin
    state = {QUAD_W{1'b0}};
    for (p = 0; p < POLS; p = p + 1) begin
      state = head[p] ? {QUAD_W{1'b0}} : shift_q[p];
      for (n = 0; n < GROUPS; n = n + 1) begin
        if (head[p] && n == 0) begin
          slip[p*GROUPS+n]  = 1'b0;
          resid[p*GROUPS+n] = {THETA_W{1'b0}};
        end else begin
          slip[p*GROUPS+n] = unwrap_vld && far[p*GROUPS+n][state];
          state = step_to[p*GROUPS+n][state];
          resid[p*GROUPS+n] = dev[p*GROUPS+n][state];
        end
      end
      shift_next[p] = state;
    end
  end

  // count the slips and find the last group that slipped
  always @(*) begin
    unwrap_slip_cnt   = {COUNT_W{1'b0}};
    unwrap_slip_group = {GROUP_W{1'b0}};
    for (n = 0; n < GROUPS; n = n + 1) begin
      for (p = 0; p < POLS; p = p + 1) begin
        if (slip[p*GROUPS+n]) begin
          unwrap_slip_cnt   = unwrap_slip_cnt + 1'b1;
          unwrap_slip_group = n[GROUP_W-1:0];
        end
      end
    end
  end

  // keep the state of valid beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= 1'b0;
      for (p = 0; p < POLS; p = p + 1) begin
        last_q[p]  <= {TEST_W{1'b0}};
        quad_q[p]  <= {QUAD_W{1'b0}};
        shift_q[p] <= {QUAD_W{1'b0}};
        first_q[p] <= 1'b1;
      end
    end else begin
      pend_q <= unwrap_vld;
      for (p = 0; p < POLS; p = p + 1) begin
        if (unwrap_vld) begin
          last_q[p]  <= unwrap_phase[(p*GROUPS+GROUPS-1)*TEST_W+:TEST_W];
          quad_q[p]  <= quad_next[p];
          shift_q[p] <= shift_next[p];
          first_q[p] <= 1'b0;
        end else if (unwrap_reacq) begin
          first_q[p] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < POLS * GROUPS; k = k + 1) begin
      resid_q[k] <= resid[k];
    end
  end

  // Pull the reference and its rate by the groups of the previous beat. This
  // runs a cycle behind the unwrap, so each beat sees the reference without
  // the beat just before it, which keeps the sum out of the unwrap cycle.
  always @(*) begin
    for (p = 0; p < POLS; p = p + 1) begin
      sum[p] = {REF_W{1'b0}};
      for (n = 0; n < GROUPS; n = n + 1) begin
        sum[p] = sum[p] + {{(REF_W - THETA_W) {resid_q[p*GROUPS+n][THETA_W-1]}},
            resid_q[p*GROUPS+n]};
      end
      advance[p] = $signed({{(ADVANCE_W - RATE_W) {rate_q[p][RATE_W-1]}}, rate_q[p]}) * RATE_GAIN;
      advance[p] = advance[p] >>> RATE_SHIFT;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (p = 0; p < POLS; p = p + 1) begin
        ref_q[p]  <= {REF_W{1'b0}};
        rate_q[p] <= {RATE_W{1'b0}};
      end
    end else begin
      for (p = 0; p < POLS; p = p + 1) begin
        if (unwrap_vld && head[p]) begin
          ref_q[p]  <= {{QUAD_W{1'b0}}, unwrap_phase[p*GROUPS*TEST_W+:TEST_W], REF_ZERO};
          rate_q[p] <= {RATE_W{1'b0}};
        end else if (pend_q) begin
          ref_q[p]  <= ref_q[p] + advance[p][REF_W-1:0] + sum[p];
          rate_q[p] <= rate_q[p] + {{(RATE_W - REF_W) {sum[p][REF_W-1]}}, sum[p]};
        end
      end
    end
  end

  generate
    for (gk = 0; gk < POLS * GROUPS; gk = gk + 1) begin : g_theta
      assign unwrap_theta[gk*THETA_W+:THETA_W] = theta[gk];
    end
  endgenerate

endmodule
