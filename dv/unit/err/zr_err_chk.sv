// zr_err checker

module zr_err_chk (
    clk,
    rst_n,
    mimo_sb,
    err_sb
);

  `include "zr_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [ZR_SB_W-1:0] mimo_sb;
  input logic [ZR_SB_W-1:0] err_sb;

  logic [2:0] fill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill <= '0;
    else if (fill != 3'd7) fill <= fill + 1'b1;
  end

  // Sideband leaves exactly ZR_LAT_ERR cycles after it arrives
  a_sb_latency :
  assert property (@(posedge clk) disable iff (!rst_n) (fill >= 3'(ZR_LAT_ERR)) |-> (err_sb == $past(
      mimo_sb, ZR_LAT_ERR
  )))
  else $error("zr_err: err_sb is not mimo_sb delayed by %0d cycles", ZR_LAT_ERR);

endmodule

bind zr_err zr_err_chk u_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .mimo_sb(mimo_sb),
    .err_sb (err_sb)
);
