// Phase unwrap and slip detection

module zr_cpr_unwrap (
    clk,
    rst_n,
    unwrap_phase,
    unwrap_vld,
    unwrap_reacq,
    unwrap_thr,
    unwrap_theta,
    unwrap_slip_cnt,
    unwrap_slip_sub
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer POLS = 2;
  localparam integer SUBS = 4;
  localparam integer TEST_W = 5;
  localparam integer QUAD_W = 2;
  localparam integer THETA_W = TEST_W + QUAD_W;
  localparam integer DELTA_W = TEST_W + 1;
  localparam integer SIZE_W = 6;
  localparam integer COUNT_W = 4;
  localparam integer SUB_W = 2;
  localparam signed [DELTA_W-1:0] DELTA_UP = 16;
  localparam signed [DELTA_W-1:0] DELTA_DOWN = -17;
  localparam [DELTA_W-1:0] QUARTER = 1 << TEST_W;

  input wire clk;
  input wire rst_n;
  input wire [POLS*SUBS*TEST_W-1:0] unwrap_phase;
  input wire unwrap_vld;
  input wire unwrap_reacq;
  input wire [ZR_SLIP_THR_W-1:0] unwrap_thr;
  output wire [POLS*SUBS*THETA_W-1:0] unwrap_theta;
  output reg [COUNT_W-1:0] unwrap_slip_cnt;
  output reg [SUB_W-1:0] unwrap_slip_sub;

  reg [TEST_W-1:0] last_q[0:POLS-1];
  reg [QUAD_W-1:0] quad_q[0:POLS-1];
  reg first_q[0:POLS-1];
  reg [TEST_W-1:0] last_next[0:POLS-1];
  reg [QUAD_W-1:0] quad_next[0:POLS-1];
  reg first_next[0:POLS-1];
  reg [THETA_W-1:0] theta[0:POLS*SUBS-1];
  reg slip[0:POLS*SUBS-1];
  reg signed [DELTA_W-1:0] delta;
  reg signed [DELTA_W-1:0] step;
  reg [SIZE_W-1:0] size;
  reg [TEST_W-1:0] estimate;
  integer p;
  integer n;
  genvar gk;

  // walk the four sub-blocks of each polarization in order
  always @(*) begin
    delta = {DELTA_W{1'b0}};
    step = {DELTA_W{1'b0}};
    size = {SIZE_W{1'b0}};
    estimate = {TEST_W{1'b0}};
    for (p = 0; p < POLS; p = p + 1) begin
      last_next[p]  = last_q[p];
      quad_next[p]  = quad_q[p];
      first_next[p] = first_q[p] || unwrap_reacq;
      for (n = 0; n < SUBS; n = n + 1) begin
        estimate = unwrap_phase[(p*SUBS+n)*TEST_W+:TEST_W];
        if (first_next[p]) begin
          quad_next[p]   = {QUAD_W{1'b0}};
          slip[p*SUBS+n] = 1'b0;
        end else begin
          delta = $signed({1'b0, estimate}) - $signed({1'b0, last_next[p]});
          // A quarter turn is 32 steps, so adding or taking it away gives the same 6-bit step.
          if (delta >= DELTA_UP) begin
            step = delta + QUARTER;
            quad_next[p] = quad_next[p] - 2'd1;
          end else if (delta <= DELTA_DOWN) begin
            step = delta + QUARTER;
            quad_next[p] = quad_next[p] + 2'd1;
          end else begin
            step = delta;
          end
          size = step[DELTA_W-1] ? {-step[DELTA_W-2:0], 1'b0} : {step[DELTA_W-2:0], 1'b0};
          slip[p*SUBS+n] = unwrap_vld && ({2'b00, size} >= unwrap_thr);
        end
        theta[p*SUBS+n] = {quad_next[p], estimate};
        last_next[p] = estimate;
        first_next[p] = 1'b0;
      end
    end
  end

  // count the slips and find the last one
  always @(*) begin
    unwrap_slip_cnt = {COUNT_W{1'b0}};
    unwrap_slip_sub = {SUB_W{1'b0}};
    for (n = 0; n < SUBS; n = n + 1) begin
      for (p = 0; p < POLS; p = p + 1) begin
        if (slip[p*SUBS+n]) begin
          unwrap_slip_cnt = unwrap_slip_cnt + 4'd1;
          unwrap_slip_sub = n[SUB_W-1:0];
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
        first_q[p] <= 1'b1;
      end
    end else begin
      for (p = 0; p < POLS; p = p + 1) begin
        if (unwrap_vld) begin
          last_q[p]  <= last_next[p];
          quad_q[p]  <= quad_next[p];
          first_q[p] <= 1'b0;
        end else if (unwrap_reacq) begin
          first_q[p] <= 1'b1;
        end
      end
    end
  end

  generate
    for (gk = 0; gk < POLS * SUBS; gk = gk + 1) begin : g_theta
      assign unwrap_theta[gk*THETA_W+:THETA_W] = theta[gk];
    end
  endgenerate

endmodule
