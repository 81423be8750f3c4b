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

  localparam integer PROD_W = 2 * ZR_SMP_W;
  localparam integer TERM_W = PROD_W + 1;

  input wire clk;
  input signed [ZR_SMP_W-1:0] lane_xi;
  input signed [ZR_SMP_W-1:0] lane_xq;
  input signed [ZR_SMP_W-1:0] lane_yi;
  input signed [ZR_SMP_W-1:0] lane_yq;
  output reg signed [TERM_W-1:0] lane_cr;
  output reg signed [TERM_W-1:0] lane_ci;
  output reg signed [TERM_W-1:0] lane_px;
  output reg signed [TERM_W-1:0] lane_py;

  reg signed [PROD_W-1:0] xi_yi_q;
  reg signed [PROD_W-1:0] xq_yq_q;
  reg signed [PROD_W-1:0] xq_yi_q;
  reg signed [PROD_W-1:0] xi_yq_q;
  reg signed [PROD_W-1:0] xi_xi_q;
  reg signed [PROD_W-1:0] xq_xq_q;
  reg signed [PROD_W-1:0] yi_yi_q;
  reg signed [PROD_W-1:0] yq_yq_q;

  // Multiply the polarizations and each with itself
  always @(posedge clk) begin
    xi_yi_q <= lane_xi * lane_yi;
    xq_yq_q <= lane_xq * lane_yq;
    xq_yi_q <= lane_xq * lane_yi;
    xi_yq_q <= lane_xi * lane_yq;
    xi_xi_q <= lane_xi * lane_xi;
    xq_xq_q <= lane_xq * lane_xq;
    yi_yi_q <= lane_yi * lane_yi;
    yq_yq_q <= lane_yq * lane_yq;
  end

  // Form the correlation and the two powers
  always @(posedge clk) begin
    lane_cr <= {xi_yi_q[PROD_W-1], xi_yi_q} + {xq_yq_q[PROD_W-1], xq_yq_q};
    lane_ci <= {xq_yi_q[PROD_W-1], xq_yi_q} - {xi_yq_q[PROD_W-1], xi_yq_q};
    lane_px <= {xi_xi_q[PROD_W-1], xi_xi_q} + {xq_xq_q[PROD_W-1], xq_xq_q};
    lane_py <= {yi_yi_q[PROD_W-1], yi_yi_q} + {yq_yq_q[PROD_W-1], yq_yq_q};
  end

endmodule
