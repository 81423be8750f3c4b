// zr_mimo checker

module zr_mimo_chk (
    clk,
    rst_n,
    upd_taps,
    upd_taps_pre,
    upd_taps_off,
    win_sb,
    mimo_sb
);

  `include "zr_params.vh"
  `include "zr_taps.vh"

  input logic clk;
  input logic rst_n;
  input logic [ZR_TAPBUS_W-1:0] upd_taps;
  input logic upd_taps_pre;
  input logic [ZR_OFF_W-1:0] upd_taps_off;
  input logic [ZR_SB_W-1:0] win_sb;
  input logic [ZR_SB_W-1:0] mimo_sb;

  // Wait for the first reset
  // At the top level rst_n comes from the reset synchronizer, whose flops
  // hold random values until the first clock edge of a run from random
  // initial state. The checks start one edge after an edge that met rst_n
  // low, and the flag is cleared by an initial block, not by rst_n.
  bit rst_seen;

  initial rst_seen = 1'b0;

  always @(posedge clk) if (!rst_n) rst_seen <= 1'b1;

  logic [ZR_SB_W-1:0] sb_pipe[ZR_LAT_MIMO];
  logic [1:0] fill;

  // Track the sideband
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill <= '0;
    end else begin
      if (fill != 2'(ZR_LAT_MIMO)) fill <= fill + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    sb_pipe[0] <= win_sb;
    for (int s = 1; s < ZR_LAT_MIMO; s++) sb_pipe[s] <= sb_pipe[s-1];
  end

  a_sb_delay :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      (fill == 2'(ZR_LAT_MIMO)) |-> (mimo_sb == sb_pipe[ZR_LAT_MIMO-1]));

  a_sb_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      (fill != 2'(ZR_LAT_MIMO)) |-> (mimo_sb == '0));

  a_pre_off :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      upd_taps_pre |-> (int'(upd_taps_off) < ZR_LANES));

  // Check each tap against its stored width
  for (genvar c = 0; c < ZR_NCOEF; c++) begin : g_coef
    localparam int Width = 1 + int'(ZR_TAP_BW[4*c+:4]) - int'(ZR_TAP_D[4*c+:4]);
    for (genvar part = 0; part < 2; part++) begin : g_part
      wire [ZR_TAP_W-Width:0] upper = upd_taps[c*ZR_COEF_W+part*ZR_TAP_W+Width-1+:ZR_TAP_W-Width+1];

      a_tap_width :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) ((&upper) || !(|upper)));
    end
  end

endmodule

bind zr_mimo zr_mimo_chk u_mimo_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .upd_taps    (upd_taps),
    .upd_taps_pre(upd_taps_pre),
    .upd_taps_off(upd_taps_off),
    .win_sb      (win_sb),
    .mimo_sb     (mimo_sb)
);
