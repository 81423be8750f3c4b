// Singularity detector, one lane

module zr_mon_sing_lane (
    clk,
    lane_xi,
    lane_xq,
    lane_yi,
    lane_yq,
    lane_cr,
    lane_ci,
    lane_px,
    lane_py
);

  `include "zr_params.vh"

  localparam integer TERM_W = 2 * ZR_SMP_W + 1;

  input wire clk;
  input signed [ZR_SMP_W-1:0] lane_xi;
  input signed [ZR_SMP_W-1:0] lane_xq;
  input signed [ZR_SMP_W-1:0] lane_yi;
  input signed [ZR_SMP_W-1:0] lane_yq;
  output reg signed [TERM_W-1:0] lane_cr;
  output reg signed [TERM_W-1:0] lane_ci;
  output reg signed [TERM_W-1:0] lane_px;
  output reg signed [TERM_W-1:0] lane_py;

  reg signed [ZR_SMP_W-1:0] xi_q;
  reg signed [ZR_SMP_W-1:0] xq_q;
  reg signed [ZR_SMP_W-1:0] yi_q;
  reg signed [ZR_SMP_W-1:0] yq_q;

  // Register the lane
  always @(posedge clk) begin
    xi_q <= lane_xi;
    xq_q <= lane_xq;
    yi_q <= lane_yi;
    yq_q <= lane_yq;
  end

  // Form the correlation and the two powers
  // Each output is one sum of two products, so that the partial products
  // of both share one compressor tree and one carry-propagate adder.
  always @(posedge clk) begin
    lane_cr <= xi_q * yi_q + xq_q * yq_q;
    lane_ci <= xq_q * yi_q - xi_q * yq_q;
    lane_px <= xi_q * xi_q + xq_q * xq_q;
    lane_py <= yi_q * yi_q + yq_q * yq_q;
  end

endmodule
