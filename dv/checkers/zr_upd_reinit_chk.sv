// zr_upd Y reinit checker

module zr_upd_reinit_chk (
    clk,
    rst_n,
    upd_epoch,
    upd_reinit_busy,
    upd_reinit_done,
    upd_reinit_sat
);

  `include "zr_params.vh"

  localparam int RUN_CYCLES = 63;

  input logic clk;
  input logic rst_n;
  input logic [ZR_EPOCH_W-1:0] upd_epoch;
  input logic upd_reinit_busy;
  input logic upd_reinit_done;
  input logic [6:0] upd_reinit_sat;

  // Wait for the first reset
  // At the top level rst_n comes from the reset synchronizer, whose flops
  // hold random values until the first clock edge of a run from random
  // initial state. The checks start one edge after an edge that met rst_n
  // low, and the flag is cleared by an initial block, not by rst_n.
  bit rst_seen;

  initial rst_seen = 1'b0;

  always @(posedge clk) if (!rst_n) rst_seen <= 1'b1;

  int busy_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_run <= 0;
    else if (upd_reinit_busy) busy_run <= busy_run + 1;
    else busy_run <= 0;
  end

  // The engine never runs longer than its schedule
  a_busy_len :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) busy_run <= RUN_CYCLES)
  else $error("zr_upd: reinit busy for more than %0d cycles", RUN_CYCLES);

  // The write ends a full run and steps the epoch
  a_done_after_run :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) upd_reinit_done |-> !upd_reinit_busy && $past(
      upd_reinit_busy
  ) && ($past(
      busy_run
  ) == RUN_CYCLES - 1))
  else $error("zr_upd: reinit done without a full run");

  a_done_epoch :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) upd_reinit_done |-> (upd_epoch != $past(
      upd_epoch
  )))
  else $error("zr_upd: reinit done without an epoch step");

  a_sat_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) !upd_reinit_done |-> (upd_reinit_sat == '0))
  else $error("zr_upd: reinit saturation count outside a write");

  a_sat_range :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) upd_reinit_sat <= 7'd84)
  else $error("zr_upd: reinit saturation count above 84");

endmodule

bind zr_upd zr_upd_reinit_chk u_reinit_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .upd_epoch      (upd_epoch),
    .upd_reinit_busy(upd_reinit_busy),
    .upd_reinit_done(upd_reinit_done),
    .upd_reinit_sat (upd_reinit_sat)
);
