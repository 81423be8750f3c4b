// Overlapped window

module zr_win (
    clk,
    rst_n,
    tr_xi,
    tr_xq,
    tr_yi,
    tr_yq,
    tr_sb,
    tr_dual_xi,
    tr_dual_xq,
    tr_dual_yi,
    tr_dual_yq,
    win_xi,
    win_xq,
    win_yi,
    win_yq,
    win_sb,
    win_alt_xi,
    win_alt_xq,
    win_alt_yi,
    win_alt_yq,
    win_lane_xi,
    win_lane_xq,
    win_lane_yi,
    win_lane_yq
);

  `include "zr_params.vh"

  localparam integer SMP_BUS_W = ZR_SMPS * ZR_SMP_W;
  localparam integer WIN_BUS_W = ZR_WIN_SMPS * ZR_SMP_W;
  localparam integer SLOT_BUS_W = ZR_DUAL_SLOTS * ZR_SMP_W;
  localparam integer SLICE_W = ZR_NTAPS * ZR_SMP_W;
  localparam integer LANE_BUS_W = ZR_LANES * SLICE_W;
  localparam integer COMPS = 4;
  localparam integer BASE_W = 9;
  localparam integer REM_W = 8;
  localparam [BASE_W-1:0] BEAT_SMPS = ZR_SMPS[BASE_W-1:0];
  localparam [BASE_W-1:0] LAST_SLOT = ZR_DUAL_SLOTS[BASE_W-1:0] - 1'b1;
  localparam [REM_W-1:0] BEAT_SYMS = ZR_LANES[REM_W-1:0];
  localparam [REM_W-1:0] DUAL_SYMS = ZR_DUAL_SYMS[REM_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [SMP_BUS_W-1:0] tr_xi;
  input wire [SMP_BUS_W-1:0] tr_xq;
  input wire [SMP_BUS_W-1:0] tr_yi;
  input wire [SMP_BUS_W-1:0] tr_yq;
  input wire [ZR_SB_W-1:0] tr_sb;
  input wire [SLOT_BUS_W-1:0] tr_dual_xi;
  input wire [SLOT_BUS_W-1:0] tr_dual_xq;
  input wire [SLOT_BUS_W-1:0] tr_dual_yi;
  input wire [SLOT_BUS_W-1:0] tr_dual_yq;
  output wire [WIN_BUS_W-1:0] win_xi;
  output wire [WIN_BUS_W-1:0] win_xq;
  output wire [WIN_BUS_W-1:0] win_yi;
  output wire [WIN_BUS_W-1:0] win_yq;
  output reg [ZR_SB_W-1:0] win_sb;
  output wire [WIN_BUS_W-1:0] win_alt_xi;
  output wire [WIN_BUS_W-1:0] win_alt_xq;
  output wire [WIN_BUS_W-1:0] win_alt_yi;
  output wire [WIN_BUS_W-1:0] win_alt_yq;
  output wire [LANE_BUS_W-1:0] win_lane_xi;
  output wire [LANE_BUS_W-1:0] win_lane_xq;
  output wire [LANE_BUS_W-1:0] win_lane_yi;
  output wire [LANE_BUS_W-1:0] win_lane_yq;

  reg [ZR_SB_W-1:0] beat_sb_q;
  reg [ZR_SB_W-1:0] comp_sb_q;
  reg signed [BASE_W-1:0] alt_base_q;
  reg alt_act_q;
  reg signed [REM_W-1:0] sel_rem_q;
  reg sel_pend_q;

  reg signed [BASE_W-1:0] alt_base_now;
  reg alt_act_now;
  reg signed [BASE_W-1:0] alt_base_next;
  reg [ZR_SMPS-1:0] alt_take;
  reg [ZR_SMPS*5-1:0] alt_slot;
  reg signed [BASE_W-1:0] alt_pos_wide;
  reg sel_next;
  reg signed [REM_W-1:0] sel_rem_next;

  wire beat_vld = beat_sb_q[ZR_SB_VLD];
  wire next_vld = tr_sb[ZR_SB_VLD];
  wire beat_cmt = beat_sb_q[ZR_SB_CMT];
  wire [ZR_OFF_W-1:0] beat_off = beat_sb_q[ZR_SB_OFF_LSB+:ZR_OFF_W];
  wire [SMP_BUS_W-1:0] in_main[0:COMPS-1];
  wire [SLOT_BUS_W-1:0] in_dual[0:COMPS-1];
  wire [WIN_BUS_W-1:0] out_main[0:COMPS-1];
  wire [WIN_BUS_W-1:0] out_alt[0:COMPS-1];
  wire [LANE_BUS_W-1:0] out_lane[0:COMPS-1];
  reg [ZR_LANES-1:0] lane_alt_next;


  assign in_main[0] = tr_xi;
  assign in_main[1] = tr_xq;
  assign in_main[2] = tr_yi;
  assign in_main[3] = tr_yq;
  assign in_dual[0] = tr_dual_xi;
  assign in_dual[1] = tr_dual_xq;
  assign in_dual[2] = tr_dual_yi;
  assign in_dual[3] = tr_dual_yq;

  // find the dual-path slot of each sample on tr_*
  always @* begin : alt_base_comb
    integer s;
    alt_base_now = tr_sb[ZR_SB_SCMT] ?
        $signed({{(BASE_W - ZR_SOFF_W) {1'b0}}, tr_sb[ZR_SB_SOFF_LSB+:ZR_SOFF_W]}) : alt_base_q;
    alt_act_now = tr_sb[ZR_SB_SCMT] || alt_act_q;
    alt_base_next = alt_base_now - $signed(BEAT_SMPS);
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      alt_pos_wide = $signed(s[BASE_W-1:0]) - alt_base_now;
      alt_take[s] = alt_act_now && (alt_pos_wide >= $signed(ZR_DUAL_ALT_FIRST[BASE_W-1:0])) &&
          (alt_pos_wide <= $signed(ZR_DUAL_ALT_LAST[BASE_W-1:0]));
      alt_slot[5*s+:5] = alt_take[s] ? alt_pos_wide[4:0] : 5'd0;
    end
  end

  // pick the window of the beats after the commit beat
  always @* begin
    if (beat_cmt) begin
      sel_next = 1'b0;
      sel_rem_next = $signed({{(REM_W - ZR_OFF_W) {1'b0}}, beat_off}) + $signed(DUAL_SYMS) -
          $signed(BEAT_SYMS);
    end else begin
      sel_next = sel_pend_q;
      sel_rem_next = sel_rem_q - $signed(BEAT_SYMS);
    end
  end

  // Select the lanes that read the alternate window on the commit beat
  always @* begin : lane_alt_comb
    integer s;
    for (s = 0; s < ZR_LANES; s = s + 1) begin
      lane_alt_next[s] = beat_cmt && (s[ZR_OFF_W-1:0] >= beat_off);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_sb_q  <= {ZR_SB_W{1'b0}};
      comp_sb_q  <= {ZR_SB_W{1'b0}};
      win_sb     <= {ZR_SB_W{1'b0}};
      alt_base_q <= {BASE_W{1'b0}};
      alt_act_q  <= 1'b0;
      sel_rem_q  <= {REM_W{1'b0}};
      sel_pend_q <= 1'b0;
    end else begin
      beat_sb_q <= tr_sb;
      comp_sb_q <= beat_sb_q;
      win_sb <= comp_sb_q;
      alt_base_q <= alt_base_next;
      alt_act_q <= alt_act_now && ((alt_base_next + $signed(LAST_SLOT)) >= 0);
      sel_rem_q <= sel_rem_next;
      sel_pend_q <= (beat_cmt || sel_pend_q) && !sel_rem_next[REM_W-1];
    end
  end

  genvar k;

  // Component windows
  generate
    for (k = 0; k < COMPS; k = k + 1) begin : g_comp
      zr_win_comp u_comp (
          .clk          (clk),
          .rst_n        (rst_n),
          .comp_beat_vld(beat_vld),
          .comp_next_vld(next_vld),
          .comp_sel_next(sel_next),
          .comp_alt_take(alt_take),
          .comp_alt_slot(alt_slot),
          .comp_lane_alt(lane_alt_next),
          .comp_main    (in_main[k]),
          .comp_dual    (in_dual[k]),
          .comp_win     (out_main[k]),
          .comp_alt_win (out_alt[k]),
          .comp_lane_win(out_lane[k])
      );
    end
  endgenerate

  assign win_xi = out_main[0];
  assign win_xq = out_main[1];
  assign win_yi = out_main[2];
  assign win_yq = out_main[3];
  assign win_alt_xi = out_alt[0];
  assign win_alt_xq = out_alt[1];
  assign win_alt_yi = out_alt[2];
  assign win_alt_yq = out_alt[3];
  assign win_lane_xi = out_lane[0];
  assign win_lane_xq = out_lane[1];
  assign win_lane_yi = out_lane[2];
  assign win_lane_yq = out_lane[3];

endmodule
