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
    dc_shift_switch
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam int SbDelay = ZR_LAT_FE;

  input logic clk;
  input logic rst_n;
  input logic [ZR_SB_W-1:0] csr_sb;
  input logic [ZR_SB_W-1:0] fe_sb;
  input logic [ZR_POW_W-1:0] fe_pow;
  input logic dc_en_act;
  input logic dc_en_switch;
  input logic [ZR_DC_SHIFT_W-1:0] dc_shift_act;
  input logic dc_shift_switch;

  int since_reset;

  // count cycles since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  // sideband delayed by the unit latency
  assert property (@(posedge clk) disable iff (!rst_n) (since_reset >= SbDelay) |-> (fe_sb == $past(
      csr_sb, SbDelay
  )))
  else $error("zr_fe_chk: fe_sb is not csr_sb delayed by %0d cycles", SbDelay);

  // no power for a beat that is not valid
  assert property (@(posedge clk) disable iff (!rst_n) !fe_sb[ZR_SB_VLD] |-> (fe_pow == '0))
  else $error("zr_fe_chk: fe_pow is %0d on a beat that is not valid", fe_pow);

  // settings change only at their switch points
  assert property (@(posedge clk) disable iff (!rst_n) (since_reset >= 1 && dc_en_act != $past(
      dc_en_act
  )) |-> $past(
      dc_en_switch
  ))
  else $error("zr_fe_chk: dc_en changed away from a switch point");

  assert property (@(posedge clk) disable iff (!rst_n) (since_reset >= 1 && dc_shift_act != $past(
      dc_shift_act
  )) |-> $past(
      dc_shift_switch
  ))
  else $error("zr_fe_chk: dc_shift changed away from a switch point");

endmodule

bind zr_fe zr_fe_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .csr_sb         (csr_sb),
    .fe_sb          (fe_sb),
    .fe_pow         (fe_pow),
    .dc_en_act      (fe_dc_en_act),
    .dc_en_switch   (fe_scmt_s1),
    .dc_shift_act   (fe_dc_shift_act),
    .dc_shift_switch(fe_shift_load_s4)
);
