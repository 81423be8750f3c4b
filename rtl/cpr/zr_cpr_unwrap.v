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
  localparam integer THETA_W = TEST_W + QUAD_W;
  localparam integer DELTA_W = TEST_W + 1;
  localparam integer SIZE_W = THETA_W + 1;
  localparam integer REF_W = THETA_W + REF_SHIFT;
  localparam integer RESID_W = REF_W;
  localparam integer RATE_W = 20;
  localparam integer ADVANCE_W = RATE_W + 4;
  localparam signed [ADVANCE_W-1:0] RATE_GAIN = GROUPS[ADVANCE_W-1:0];
  localparam integer COUNT_W = 8;
  localparam integer GROUP_W = 4;
  localparam signed [DELTA_W-1:0] DELTA_UP = 16;
  localparam signed [DELTA_W-1:0] DELTA_DOWN = -17;
  localparam [THETA_W-1:0] QUARTER = 1 << TEST_W;
  localparam [REF_SHIFT-1:0] REF_ZERO = {REF_SHIFT{1'b0}};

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
  reg [REF_W-1:0] ref_q[0:POLS-1];
  reg [RATE_W-1:0] rate_q[0:POLS-1];
  reg [RATE_W-1:0] rate_next[0:POLS-1];
  reg [RATE_W-1:0] rate_start;
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [ADVANCE_W-1:0] advance;
  /* verilator lint_on UNUSEDSIGNAL */
  reg first_q[0:POLS-1];
  reg [TEST_W-1:0] last_next[0:POLS-1];
  reg [QUAD_W-1:0] quad_next[0:POLS-1];
  reg [REF_W-1:0] ref_next[0:POLS-1];
  reg first_next[0:POLS-1];
  reg [THETA_W-1:0] theta[0:POLS*GROUPS-1];
  reg slip[0:POLS*GROUPS-1];
  reg [REF_W-1:0] ref_start;
  reg [THETA_W-1:0] ref_phase;
  reg [QUAD_W-1:0] shift;
  reg [RESID_W-1:0] resid;
  reg signed [DELTA_W-1:0] delta;
  reg signed [THETA_W-1:0] dev;
  reg [SIZE_W-1:0] size;
  reg [TEST_W-1:0] estimate;
  reg head;
  integer p;
  integer n;
  genvar gk;

  // walk the groups of each polarization in order
  always @(*) begin
    delta = {DELTA_W{1'b0}};
    dev = {THETA_W{1'b0}};
    size = {SIZE_W{1'b0}};
    estimate = {TEST_W{1'b0}};
    ref_start = {REF_W{1'b0}};
    ref_phase = {THETA_W{1'b0}};
    shift = {QUAD_W{1'b0}};
    resid = {RESID_W{1'b0}};
    rate_start = {RATE_W{1'b0}};
    advance = {ADVANCE_W{1'b0}};
    head = 1'b0;
    for (p = 0; p < POLS; p = p + 1) begin
      last_next[p] = last_q[p];
      quad_next[p] = quad_q[p];
      first_next[p] = first_q[p] || unwrap_reacq;

      // start the reference on the first group after reset or reacquisition
      head = first_next[p];
      ref_start = head ? {{QUAD_W{1'b0}}, unwrap_phase[p*GROUPS*TEST_W+:TEST_W], REF_ZERO}
          : ref_q[p];
      ref_phase = ref_start[REF_W-1:REF_SHIFT] + {{(THETA_W - 1) {1'b0}}, ref_start[REF_SHIFT-1]};
      shift = {QUAD_W{1'b0}};
      resid = {RESID_W{1'b0}};

      for (n = 0; n < GROUPS; n = n + 1) begin
        estimate = unwrap_phase[(p*GROUPS+n)*TEST_W+:TEST_W];
        slip[p*GROUPS+n] = 1'b0;
        if (first_next[p]) begin
          quad_next[p] = {QUAD_W{1'b0}};
        end else begin
          delta = $signed({1'b0, estimate}) - $signed({1'b0, last_next[p]});
          if (delta >= DELTA_UP) begin
            quad_next[p] = quad_next[p] - 2'd1;
          end else if (delta <= DELTA_DOWN) begin
            quad_next[p] = quad_next[p] + 2'd1;
          end
        end
        theta[p*GROUPS+n] = {quad_next[p], estimate};

        // compare with the reference, which moves a quarter turn per slip
        if (!first_next[p]) begin
          dev  = theta[p*GROUPS+n] - ref_phase - {shift, {TEST_W{1'b0}}};
          size = dev[THETA_W-1] ? {-dev, 1'b0} : {dev, 1'b0};
          if ({1'b0, size} >= {{(SIZE_W + 1 - ZR_SLIP_THR_W) {1'b0}}, unwrap_thr}) begin
            slip[p*GROUPS+n] = unwrap_vld;
            if (dev[THETA_W-1]) begin
              shift = shift - 2'd1;
              dev   = dev + QUARTER;
            end else begin
              shift = shift + 2'd1;
              dev   = dev - QUARTER;
            end
          end
          resid = resid + {{(RESID_W - THETA_W) {dev[THETA_W-1]}}, dev};
        end
        last_next[p]  = estimate;
        first_next[p] = 1'b0;
      end

      // advance the reference by its rate, then pull both towards the groups
      rate_start = head ? {RATE_W{1'b0}} : rate_q[p];
      advance = $signed({{(ADVANCE_W - RATE_W) {rate_start[RATE_W-1]}}, rate_start}) * RATE_GAIN;
      advance = advance >>> RATE_SHIFT;
      ref_next[p] = ref_start + advance[REF_W-1:0] + {shift, {(REF_W - QUAD_W) {1'b0}}} + resid;
      rate_next[p] = rate_start + {{(RATE_W - RESID_W) {resid[RESID_W-1]}}, resid};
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
      for (p = 0; p < POLS; p = p + 1) begin
        last_q[p]  <= {TEST_W{1'b0}};
        quad_q[p]  <= {QUAD_W{1'b0}};
        ref_q[p]   <= {REF_W{1'b0}};
        rate_q[p]  <= {RATE_W{1'b0}};
        first_q[p] <= 1'b1;
      end
    end else begin
      for (p = 0; p < POLS; p = p + 1) begin
        if (unwrap_vld) begin
          last_q[p]  <= last_next[p];
          quad_q[p]  <= quad_next[p];
          ref_q[p]   <= ref_next[p];
          rate_q[p]  <= rate_next[p];
          first_q[p] <= 1'b0;
        end else if (unwrap_reacq) begin
          first_q[p] <= 1'b1;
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
