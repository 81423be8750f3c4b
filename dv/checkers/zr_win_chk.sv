// zr_win checker

module zr_win_chk (
    clk,
    rst_n,
    tr_sb,
    win_xi,
    win_xq,
    win_yi,
    win_yq,
    win_sb,
    win_alt_xi,
    win_alt_xq,
    win_alt_yi,
    win_alt_yq,
    alt_busy
);

  `include "zr_params.vh"

  localparam integer WIN_BUS_W = ZR_WIN_SMPS * ZR_SMP_W;
  localparam integer BACK_FIRST = (ZR_WIN_LEAD > ZR_SMPS) ? ZR_WIN_LEAD - ZR_SMPS : 0;
  localparam integer BACK_W = (ZR_WIN_LEAD - BACK_FIRST) * ZR_SMP_W;
  localparam integer NEXT_FIRST = ZR_SMPS + ZR_WIN_LEAD;
  localparam integer NEXT_SMPS = (ZR_WIN_SMPS - NEXT_FIRST < ZR_SMPS) ? ZR_WIN_SMPS - NEXT_FIRST : ZR_SMPS;
  localparam integer NEXT_W = NEXT_SMPS * ZR_SMP_W;

  input logic clk;
  input logic rst_n;
  input logic [ZR_SB_W-1:0] tr_sb;
  input logic [WIN_BUS_W-1:0] win_xi;
  input logic [WIN_BUS_W-1:0] win_xq;
  input logic [WIN_BUS_W-1:0] win_yi;
  input logic [WIN_BUS_W-1:0] win_yq;
  input logic [ZR_SB_W-1:0] win_sb;
  input logic [WIN_BUS_W-1:0] win_alt_xi;
  input logic [WIN_BUS_W-1:0] win_alt_xq;
  input logic [WIN_BUS_W-1:0] win_alt_yi;
  input logic [WIN_BUS_W-1:0] win_alt_yq;
  input logic alt_busy;

  // Wait for the first reset
  // At the top level rst_n comes from the reset synchronizer, whose flops
  // hold random values until the first clock edge of a run from random
  // initial state. The checks start one edge after an edge that met rst_n
  // low, and the flag is cleared by an initial block, not by rst_n.
  bit rst_seen;

  initial rst_seen = 1'b0;

  always @(posedge clk) if (!rst_n) rst_seen <= 1'b1;

  logic [ZR_SB_W-1:0] sb_d[ZR_LAT_WIN];
  logic prev_vld;
  logic [2:0] fill;
  logic [2:0] idle;

  wire next_vld = sb_d[ZR_LAT_WIN-2][ZR_SB_VLD];

  // Track the sideband and the beat before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill <= '0;
      idle <= '0;
      for (int i = 0; i < ZR_LAT_WIN; i++) sb_d[i] <= '0;
      prev_vld <= 1'b0;
    end else begin
      if (fill != 3'(ZR_LAT_WIN + 1)) fill <= fill + 3'd1;
      if (alt_busy) idle <= '0;
      else if (idle != 3'd7) idle <= idle + 3'd1;
      sb_d[0] <= tr_sb;
      for (int i = 1; i < ZR_LAT_WIN; i++) sb_d[i] <= sb_d[i-1];
      prev_vld <= win_sb[ZR_SB_VLD];
    end
  end

  a_sb_delay :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) win_sb == sb_d[ZR_LAT_WIN-1]);

  a_back_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      (fill == 3'(ZR_LAT_WIN + 1) && !prev_vld) |-> (win_xi[BACK_FIRST*ZR_SMP_W+:BACK_W] == '0
          && win_xq[BACK_FIRST*ZR_SMP_W+:BACK_W] == '0 && win_yi[BACK_FIRST*ZR_SMP_W+:BACK_W] == '0
          && win_yq[BACK_FIRST*ZR_SMP_W+:BACK_W] == '0));

  a_next_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      (fill == 3'(ZR_LAT_WIN + 1) && !next_vld) |-> (win_xi[NEXT_FIRST*ZR_SMP_W+:NEXT_W] == '0
          && win_xq[NEXT_FIRST*ZR_SMP_W+:NEXT_W] == '0 && win_yi[NEXT_FIRST*ZR_SMP_W+:NEXT_W] == '0
          && win_yq[NEXT_FIRST*ZR_SMP_W+:NEXT_W] == '0));

  // both windows agree once no dual-path sample is in reach
  a_alt_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      (fill == 3'(ZR_LAT_WIN + 1) && idle >= 3'(ZR_LAT_WIN + 3) && !alt_busy) |-> (win_alt_xi == win_xi
          && win_alt_xq == win_xq && win_alt_yi == win_yi && win_alt_yq == win_yq));

endmodule

bind zr_win zr_win_chk u_win_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .tr_sb (tr_sb),
    .win_xi(win_xi),
    .win_xq(win_xq),
    .win_yi(win_yi),
    .win_yq(win_yq),
    .win_sb(win_sb),
    .win_alt_xi(win_alt_xi),
    .win_alt_xq(win_alt_xq),
    .win_alt_yi(win_alt_yi),
    .win_alt_yq(win_alt_yq),
    .alt_busy(alt_act_now)
);
