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

  start_busy :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> busy);

  done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy);

endmodule

bind zr_recip zr_recip_chk u_recip_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .start(start),
    .busy (busy),
    .done (done)
);
