// zr_err checker

module zr_err_chk (
    clk,
    rst_n,
    mimo_sb,
    err_sb,
    err_rung
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  input logic clk;
  input logic rst_n;
  input logic [ZR_SB_W-1:0] mimo_sb;
  input logic [ZR_SB_W-1:0] err_sb;
  input logic [ZR_RUNG_W-1:0] err_rung;

  // Wait for the first reset
  // At the top level rst_n comes from the reset synchronizer, whose flops
  // hold random values until the first clock edge of a run from random
  // initial state. The checks start one edge after an edge that met rst_n
  // low, and the flag is cleared by an initial block, not by rst_n.
  bit rst_seen;

  initial rst_seen = 1'b0;

  always @(posedge clk) if (!rst_n) rst_seen <= 1'b1;

  logic [2:0] fill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill <= '0;
    else if (fill != 3'd7) fill <= fill + 1'b1;
  end

  // Sideband leaves exactly ZR_LAT_ERR cycles after it arrives
  a_sb_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) (fill >= 3'(ZR_LAT_ERR)) |-> (err_sb == $past(
      mimo_sb, ZR_LAT_ERR
  )))
  else $error("zr_err: err_sb is not mimo_sb delayed by %0d cycles", ZR_LAT_ERR);


  // Remember the rung of the last valid error beat
  logic rung_seen;
  logic [ZR_RUNG_W-1:0] rung_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rung_seen <= 1'b0;
      rung_last <= '0;
    end else if (err_sb[ZR_SB_VLD]) begin
      rung_seen <= 1'b1;
      rung_last <= err_rung;
    end
  end

  // The rung holds, climbs by one, restarts at 0 or shows the ladder off.
  // A commit that turns the ladder back on may leave rung 15 for any rung.
  logic rung_check;
  assign rung_check = rung_seen && err_sb[ZR_SB_VLD] && rung_last != '1;

  a_rung_step :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) rung_check |-> (err_rung == rung_last
      || err_rung == rung_last + 1'b1 || err_rung == '0 || err_rung == '1))
  else $error("zr_err: err_rung went from %0d to %0d", rung_last, err_rung);

endmodule

bind zr_err zr_err_chk u_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .mimo_sb (mimo_sb),
    .err_sb  (err_sb),
    .err_rung(err_rung)
);
