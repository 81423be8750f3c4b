// zr_foe invariants

module zr_foe_chk (
    clk,
    rst_n,
    mimo_sb,
    foe_sb
);

  `include "zr_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [ZR_SB_W-1:0] mimo_sb;
  input logic [ZR_SB_W-1:0] foe_sb;

  // Wait for the first reset
  // At the top level rst_n comes from the reset synchronizer, whose flops
  // hold random values until the first clock edge of a run from random
  // initial state. The checks start one edge after an edge that met rst_n
  // low, and the flag is cleared by an initial block, not by rst_n.
  bit rst_seen;

  initial rst_seen = 1'b0;

  always @(posedge clk) if (!rst_n) rst_seen <= 1'b1;

  int unsigned since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  // the sideband leaves exactly ZR_LAT_FOE cycles after it arrived
  sb_delay :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      since_reset >= ZR_LAT_FOE |-> foe_sb == $past(
      mimo_sb, ZR_LAT_FOE
  ));

  // nothing valid leaves before the pipeline has filled
  sb_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      since_reset < ZR_LAT_FOE |-> !foe_sb[ZR_SB_VLD]);

endmodule

bind zr_foe zr_foe_chk u_foe_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .mimo_sb(mimo_sb),
    .foe_sb (foe_sb)
);
