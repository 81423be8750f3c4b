// zr_recip handshake

module zr_recip_chk (
    clk,
    rst_n,
    start,
    busy,
    done
);

  input logic clk;
  input logic rst_n;
  input logic start;
  input logic busy;
  input logic done;

  // Wait for the first reset
  // At the top level rst_n comes from the reset synchronizer, whose flops
  // hold random values until the first clock edge of a run from random
  // initial state. The checks start one edge after an edge that met rst_n
  // low, and the flag is cleared by an initial block, not by rst_n.
  bit rst_seen;

  initial rst_seen = 1'b0;

  always @(posedge clk) if (!rst_n) rst_seen <= 1'b1;

  start_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) start |=> busy);

  done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) done |=> !done);

  done_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) done |-> !busy);

endmodule

bind zr_recip zr_recip_chk u_recip_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .start(start),
    .busy (busy),
    .done (done)
);
