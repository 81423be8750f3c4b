// zr_fe checker

module zr_fe_chk (
    clk,
    rst_n,
    csr_sb,
    fe_sb,
    fe_pow,
    dc_en_act,
    dc_en_switch,
    dc_shift_act,
    dc_shift_switch,
    dc_shift_csr,
    fe_sat,
    gain_act,
    gain_switch,
    gain_csr,
    skew_act,
    skew_switch,
    skew_csr,
    gs_en_act,
    gs_en_switch,
    gs_loop_act,
    gs_loop_switch,
    gs_loop_csr,
    dual_busy,
    dual_write,
    dual_out,
    gs_act_x,
    gs_copy_x,
    gs_act_y,
    gs_copy_y,
    gs_load,
    gs_clr
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam int SbDelay = ZR_LAT_FE;
  localparam int CrossW = 18;
  localparam int GsCoefW = 2 * ZR_GAIN_W + CrossW;

  input logic clk;
  input logic rst_n;
  input logic [ZR_SB_W-1:0] csr_sb;
  input logic [ZR_SB_W-1:0] fe_sb;
  input logic [ZR_POW_W-1:0] fe_pow;
  input logic dc_en_act;
  input logic dc_en_switch;
  input logic [ZR_DC_SHIFT_W-1:0] dc_shift_act;
  input logic dc_shift_switch;
  input logic [ZR_DC_SHIFT_W-1:0] dc_shift_csr;
  input logic [ZR_FE_SAT_W-1:0] fe_sat;
  input logic [4*ZR_GAIN_W-1:0] gain_act;
  input logic gain_switch;
  input logic [4*ZR_GAIN_W-1:0] gain_csr;
  input logic [2*ZR_SKEW_W-1:0] skew_act;
  input logic skew_switch;
  input logic [2*ZR_SKEW_W-1:0] skew_csr;
  input logic gs_en_act;
  input logic gs_en_switch;
  input logic [ZR_GS_BLK_W+ZR_GS_STEP_W+ZR_GS_PWR_W:0] gs_loop_act;
  input logic gs_loop_switch;
  input logic [ZR_GS_BLK_W+ZR_GS_STEP_W-1:0] gs_loop_csr;
  input logic dual_busy;
  input logic [ZR_DUAL_SLOTS-1:0] dual_write;
  input logic [4*ZR_DUAL_SLOTS*ZR_SMP_W-1:0] dual_out;
  input logic [GsCoefW-1:0] gs_act_x;
  input logic [GsCoefW-1:0] gs_copy_x;
  input logic [GsCoefW-1:0] gs_act_y;
  input logic [GsCoefW-1:0] gs_copy_y;
  input logic gs_load;
  input logic gs_clr;

  // Wait for the first reset
  // At the top level rst_n comes from the reset synchronizer, whose flops
  // hold random values until the first clock edge of a run from random
  // initial state. The checks start one edge after an edge that met rst_n
  // low, and the flag is cleared by an initial block, not by rst_n.
  bit rst_seen;

  initial rst_seen = 1'b0;

  always @(posedge clk) if (!rst_n) rst_seen <= 1'b1;

  int since_reset;

  // count cycles since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  // sideband delayed by the unit latency
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) (since_reset >= SbDelay) |-> (fe_sb == $past(
      csr_sb, SbDelay
  )))
  else $error("zr_fe_chk: fe_sb is not csr_sb delayed by %0d cycles", SbDelay);

  // no power for a beat that is not valid
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) !fe_sb[ZR_SB_VLD] |-> (fe_pow == '0))
  else $error("zr_fe_chk: fe_pow is %0d on a beat that is not valid", fe_pow);

  // no saturation count for a beat that is not valid
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) !fe_sb[ZR_SB_VLD] |-> (fe_sat == '0))
  else $error("zr_fe_chk: fe_sat is %0d on a beat that is not valid", fe_sat);

  // settings change only at their switch points
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) (since_reset >= 1 && gain_act != $past(
      gain_act
  )) |-> $past(
      gain_switch
  ))
  else $error("zr_fe_chk: a lane gain changed away from a switch point");

  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) (since_reset >= 1 && skew_act != $past(
      skew_act
  )) |-> $past(
      skew_switch
  ))
  else $error("zr_fe_chk: a skew changed away from a switch point");

  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) (since_reset >= 1 && gs_en_act != $past(
      gs_en_act
  )) |-> $past(
      gs_en_switch
  ))
  else $error("zr_fe_chk: gs_en changed away from a switch point");

  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) (since_reset >= 1 && gs_loop_act != $past(
      gs_loop_act
  )) |-> $past(
      gs_loop_switch
  ))
  else $error("zr_fe_chk: a Gram-Schmidt loop setting changed away from a switch point");

  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) (since_reset >= 1 && dc_en_act != $past(
      dc_en_act
  )) |-> $past(
      dc_en_switch
  ))
  else $error("zr_fe_chk: dc_en changed away from a switch point");

  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) (since_reset >= 1 && dc_shift_act != $past(
      dc_shift_act
  )) |-> $past(
      dc_shift_switch
  ))
  else $error("zr_fe_chk: dc_shift changed away from a switch point");

  // the new skew coefficients are registered a cycle ahead of the switch
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) (since_reset >= 1 && skew_switch) |->
      (skew_csr == $past(
      skew_csr
  )))
  else $error("zr_fe_chk: the shadow skew changed in the cycle before its switch");

  // Gains, DC shift and Gram-Schmidt shift load the shadow of the cycle
  // before their switch, which must equal the shadow at the switch
  assert property (@(posedge clk) disable iff (!rst_n) (since_reset >= 1 && gain_switch) |->
      (gain_csr == $past(
      gain_csr
  )))
  else $error("zr_fe_chk: the shadow gain changed in the cycle before its switch");

  assert property (@(posedge clk) disable iff (!rst_n) (since_reset >= 1 && dc_shift_switch) |=>
      (dc_shift_csr == $past(
      dc_shift_csr
  )))
  else $error("zr_fe_chk: the shadow dc_shift changed at its switch");

  assert property (@(posedge clk) disable iff (!rst_n) (since_reset >= 1 && gs_loop_switch) |->
      (gs_loop_csr == $past(
      gs_loop_csr
  )))
  else $error("zr_fe_chk: the shadow Gram-Schmidt shift changed in the cycle before its switch");

  // a dual-path slot changes only when its beat leaves
  for (genvar lane = 0; lane < 4; lane++) begin : g_hold
    for (genvar c = 0; c < ZR_DUAL_SLOTS; c++) begin : g_slot
      localparam int Lsb = (lane * ZR_DUAL_SLOTS + c) * ZR_SMP_W;
      assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) (since_reset >= 1 && dual_out[Lsb+:
          ZR_SMP_W] != $past(
          dual_out[Lsb+:ZR_SMP_W]
      )) |-> $past(
          dual_write[c]
      ))
      else $error("zr_fe_chk: dual-path slot %0d of lane %0d changed between commits", c, lane);
    end
  end

  // a new commit never meets the slots of the previous one
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) csr_sb[ZR_SB_SCMT] |-> !dual_busy)
  else $error("zr_fe_chk: an scmt beat arrived while the dual path was still writing slots");

  // the dual path sees the Gram-Schmidt coefficients in use
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) gs_copy_x == gs_act_x && gs_copy_y == gs_act_y)
  else $error("zr_fe_chk: the dual-path Gram-Schmidt coefficients differ from those in use");

  // the Gram-Schmidt accumulators clear as the loop settings load
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) gs_clr == gs_load)
  else $error("zr_fe_chk: the Gram-Schmidt clear differs from the load of the loop settings");

endmodule

bind zr_fe zr_fe_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .csr_sb         (csr_sb),
    .fe_sb          (fe_sb),
    .fe_pow         (fe_pow),
    .dc_en_act      (fe_dc_en_act),
    .dc_en_switch   (fe_qhit_s1),
    .dc_shift_act   (fe_dc_shift_s4),
    .dc_shift_switch(fe_shift_load_s3),
    .dc_shift_csr   (csr_dc_shift),
    .fe_sat         (fe_sat),
    .gain_act       ({fe_gain_act[3], fe_gain_act[2], fe_gain_act[1], fe_gain_act[0]}),
    .gain_switch    (fe_qhit_s2),
    .gain_csr       ({csr_gain_yq, csr_gain_yi, csr_gain_xq, csr_gain_xi}),
    .skew_act       ({fe_skew_y_act, fe_skew_x_act}),
    .skew_switch    (fe_qhit_s4),
    .skew_csr       ({csr_skew_y, csr_skew_x}),
    .gs_en_act      (fe_gs_en_act),
    .gs_en_switch   (fe_qhit_s7),
    .gs_loop_act    ({fe_gs_frz_act, fe_gs_blk_act, fe_gs_step_act, fe_gs_pwr_act}),
    .gs_loop_switch (fe_gs_load_s12),
    .gs_loop_csr    ({csr_gs_blk, csr_gs_step}),
    .dual_busy      (u_dual.u_track.dual_act_q),
    .dual_write     (u_dual.dual_in_q[ZR_DUAL_SLOTS*7+:ZR_DUAL_SLOTS]),
    .dual_out       ({fe_dual_yq, fe_dual_yi, fe_dual_xq, fe_dual_xi}),
    .gs_act_x       ({u_gs_x.u_acc.act_cross_q, u_gs_x.u_acc.act_gq_q, u_gs_x.u_acc.act_gi_q}),
    .gs_copy_x      ({u_gs_x.u_acc.dual_cross_q, u_gs_x.u_acc.dual_gq_q, u_gs_x.u_acc.dual_gi_q}),
    .gs_act_y       ({u_gs_y.u_acc.act_cross_q, u_gs_y.u_acc.act_gq_q, u_gs_y.u_acc.act_gi_q}),
    .gs_copy_y      ({u_gs_y.u_acc.dual_cross_q, u_gs_y.u_acc.dual_gq_q, u_gs_y.u_acc.dual_gi_q}),
    .gs_load        (fe_gs_load_s12),
    .gs_clr         (fe_gs_clr_s12)
);
