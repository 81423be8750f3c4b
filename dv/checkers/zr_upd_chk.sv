// zr_upd checker

module zr_upd_chk (
    clk,
    rst_n,
    win_sb,
    err_sb,
    csr_snap,
    upd_taps,
    upd_taps_pre,
    upd_taps_off,
    upd_snap_seq,
    upd_epoch,
    upd_sat_cnt
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"
  `include "zr_taps.vh"

  localparam int SMP_DLY = ZR_LAT_MIMO + ZR_LAT_ERR;

  input logic clk;
  input logic rst_n;
  input logic [ZR_SB_W-1:0] win_sb;
  input logic [ZR_SB_W-1:0] err_sb;
  input logic csr_snap;
  input logic [ZR_TAPBUS_W-1:0] upd_taps;
  input logic upd_taps_pre;
  input logic [ZR_OFF_W-1:0] upd_taps_off;
  input logic [15:0] upd_snap_seq;
  input logic [ZR_EPOCH_W-1:0] upd_epoch;
  input logic [7:0] upd_sat_cnt;

  // Wait for the first reset
  // At the top level rst_n comes from the reset synchronizer, whose flops
  // hold random values until the first clock edge of a run from random
  // initial state. The checks start one edge after an edge that met rst_n
  // low, and the flag is cleared by an initial block, not by rst_n.
  bit rst_seen;

  initial rst_seen = 1'b0;

  always @(posedge clk) if (!rst_n) rst_seen <= 1'b1;

  logic [3:0] fill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill <= '0;
    else if (fill != 4'd15) fill <= fill + 1'b1;
  end

  // Errors meet the window samples they were computed from
  a_err_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) (fill > 4'(SMP_DLY)) |-> (err_sb == $past(
      win_sb, SMP_DLY
  )))
  else $error("zr_upd: err_sb is not win_sb delayed by %0d cycles", SMP_DLY);

  // The epoch moves by one, and only with a tap event
  a_epoch_step :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) (fill > 1) && (upd_epoch != $past(
      upd_epoch
  )) |-> (upd_epoch == $past(
      upd_epoch
  ) + 1'b1))
  else $error("zr_upd: tap epoch jumped");

  a_pre_epoch :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) (fill > 1) && upd_taps_pre |-> (upd_epoch != $past(
      upd_epoch
  )))
  else $error("zr_upd: preload without an epoch step");

  a_off_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) !upd_taps_pre |-> (upd_taps_off == '0))
  else $error("zr_upd: lane offset without a preload");

  // Snapshot count follows the command
  a_snap_seq :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) (fill > 1) |-> (upd_snap_seq == $past(
      upd_snap_seq
  ) + 16'($past(
      csr_snap
  ))))
  else $error("zr_upd: snapshot sequence out of step");

  a_sat_range :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) upd_sat_cnt <= 8'd170)
  else $error("zr_upd: saturation count above 170");

  // Every tap part is a sign extension of its stored width
  for (genvar c = 0; c < ZR_NCOEF; c++) begin : g_width
    localparam int W = 1 + int'(ZR_TAP_BW[4*c+:4]) - int'(ZR_TAP_D[4*c+:4]);

    for (genvar part = 0; part < 2; part++) begin : g_part
      wire [ZR_TAP_W-1:0] value = upd_taps[ZR_COEF_W*c+ZR_TAP_W*part+:ZR_TAP_W];

      a_stored_width :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
          (value[ZR_TAP_W-1:W-1] == '0) || (value[ZR_TAP_W-1:W-1] == '1))
      else $error("zr_upd: coefficient %0d part %0d exceeds %0d bits", c, part, W);
    end
  end

endmodule

bind zr_upd zr_upd_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .win_sb      (win_sb),
    .err_sb      (err_sb),
    .csr_snap    (csr_snap),
    .upd_taps    (upd_taps),
    .upd_taps_pre(upd_taps_pre),
    .upd_taps_off(upd_taps_off),
    .upd_snap_seq(upd_snap_seq),
    .upd_epoch   (upd_epoch),
    .upd_sat_cnt (upd_sat_cnt)
);
