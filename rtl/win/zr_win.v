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
  localparam integer LANE_STEP_W = 2 * ZR_SMP_W;
  localparam integer COMPS = 4;
  localparam integer BACK_SMPS = ZR_WIN_LEAD;
  localparam integer AHEAD_SMPS = ZR_NTAPS - 2 - ZR_WIN_LEAD;
  localparam integer NEXT_SMPS = (AHEAD_SMPS < ZR_SMPS) ? AHEAD_SMPS : ZR_SMPS;
  localparam integer LATE_SMPS = AHEAD_SMPS - NEXT_SMPS;
  localparam integer BACK_W = BACK_SMPS * ZR_SMP_W;
  localparam integer NEXT_W = NEXT_SMPS * ZR_SMP_W;
  localparam integer LATE_W = LATE_SMPS * ZR_SMP_W;
  localparam integer HELD_W = WIN_BUS_W - LATE_W;
  localparam integer TAIL_POS = ZR_SMPS * ZR_SMP_W;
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

  integer s;

  assign in_main[0] = tr_xi;
  assign in_main[1] = tr_xq;
  assign in_main[2] = tr_yi;
  assign in_main[3] = tr_yq;
  assign in_dual[0] = tr_dual_xi;
  assign in_dual[1] = tr_dual_xq;
  assign in_dual[2] = tr_dual_yi;
  assign in_dual[3] = tr_dual_yq;

  // find the dual-path slot of each sample on tr_*
  always @* begin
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
  always @* begin
    for (s = 0; s < ZR_LANES; s = s + 1) begin
      lane_alt_next[s] = beat_cmt && (s[ZR_OFF_W-1:0] >= beat_off);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_sb_q  <= {ZR_SB_W{1'b0}};
      win_sb     <= {ZR_SB_W{1'b0}};
      alt_base_q <= {BASE_W{1'b0}};
      alt_act_q  <= 1'b0;
      sel_rem_q  <= {REM_W{1'b0}};
      sel_pend_q <= 1'b0;
    end else begin
      beat_sb_q <= tr_sb;
      win_sb <= beat_sb_q;
      alt_base_q <= alt_base_next;
      alt_act_q <= alt_act_now && ((alt_base_next + $signed(LAST_SLOT)) >= 0);
      sel_rem_q <= sel_rem_next;
      sel_pend_q <= (beat_cmt || sel_pend_q) && !sel_rem_next[REM_W-1];
    end
  end

  genvar k;
  genvar l;
  generate
    for (k = 0; k < COMPS; k = k + 1) begin : g_comp
      reg [SMP_BUS_W-1:0] alt_in;
      reg [SMP_BUS_W-1:0] main_beat_q;
      reg [SMP_BUS_W-1:0] alt_beat_q;
      reg [HELD_W-1:0] main_held_q;
      reg [HELD_W-1:0] alt_held_q;
      wire [SMP_BUS_W-1:0] main_beat = beat_vld ? main_beat_q : {SMP_BUS_W{1'b0}};
      wire [SMP_BUS_W-1:0] alt_beat = beat_vld ? alt_beat_q : {SMP_BUS_W{1'b0}};
      wire [NEXT_W-1:0] main_next = next_vld ? in_main[k][NEXT_W-1:0] : {NEXT_W{1'b0}};
      wire [NEXT_W-1:0] alt_next = next_vld ? alt_in[NEXT_W-1:0] : {NEXT_W{1'b0}};
      integer p;

      // replace the samples of the alternate range
      always @* begin
        for (p = 0; p < ZR_SMPS; p = p + 1) begin
          if (alt_take[p]) begin
            alt_in[ZR_SMP_W*p+:ZR_SMP_W] = in_dual[k][ZR_SMP_W*alt_slot[5*p+:5]+:ZR_SMP_W];
          end else begin
            alt_in[ZR_SMP_W*p+:ZR_SMP_W] = in_main[k][ZR_SMP_W*p+:ZR_SMP_W];
          end
        end
      end

      // beat registers
      always @(posedge clk) begin
        main_beat_q <= in_main[k];
        alt_beat_q  <= alt_in;
      end

      wire [HELD_W-1:0] alt_held_next = {alt_next, alt_beat, alt_held_q[TAIL_POS+:BACK_W]};
      wire [HELD_W-1:0] main_held_next = sel_next ? alt_held_next
          : {main_next, main_beat, main_held_q[TAIL_POS+:BACK_W]};
      wire [WIN_BUS_W-1:0] alt_wide = {{LATE_W{1'b0}}, alt_held_next};
      wire [WIN_BUS_W-1:0] main_wide = {{LATE_W{1'b0}}, main_held_next};
      // Below five lanes the late samples of the last lanes bypass this
      // register, so its top bits are unused there.
      // verilator lint_off UNUSEDSIGNAL
      reg [LANE_BUS_W-1:0] lane_q;
      // verilator lint_on UNUSEDSIGNAL

      // window registers
      // The look-back is copied from the tail of the previous window, which
      // was gated when it was loaded. The main window takes the alternate
      // one whole on the beats after the commit beat, tail included, because
      // their look-back can reach into the alternate range.
      always @(posedge clk) begin
        alt_held_q  <= alt_held_next;
        main_held_q <= main_held_next;
      end

      // select each lane window before its register
      // On the commit beat the lanes from the commit offset on read the
      // alternate window. Selecting here spares zr_mimo a multiplexer on
      // every sample input, behind a select that fans out to all of them.
      for (l = 0; l < ZR_LANES; l = l + 1) begin : g_lane
        always @(posedge clk) begin
          lane_q[SLICE_W*l+:SLICE_W] <= lane_alt_next[l] ? alt_wide[LANE_STEP_W*l+:SLICE_W]
              : main_wide[LANE_STEP_W*l+:SLICE_W];
        end
      end

      // append samples two beats ahead
      // Below five lanes the window reaches into beat b + 2, which is on tr_*
      // in the output cycle. Those samples pass through the valid gate without
      // a register to keep the unit latency at two cycles.
      if (LATE_SMPS > 0) begin : g_late
        reg sel_q;
        // verilator lint_off UNUSEDSIGNAL
        reg [ZR_LANES-1:0] lane_alt_q;
        // verilator lint_on UNUSEDSIGNAL

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            sel_q <= 1'b0;
            lane_alt_q <= {ZR_LANES{1'b0}};
          end else begin
            sel_q <= sel_next;
            lane_alt_q <= lane_alt_next;
          end
        end

        wire [LATE_W-1:0] main_late = next_vld ? in_main[k][LATE_W-1:0] : {LATE_W{1'b0}};
        wire [LATE_W-1:0] alt_late = next_vld ? alt_in[LATE_W-1:0] : {LATE_W{1'b0}};
        wire [WIN_BUS_W-1:0] main_win = {sel_q ? alt_late : main_late, main_held_q};
        wire [WIN_BUS_W-1:0] alt_win = {alt_late, alt_held_q};

        assign out_main[k] = main_win;
        assign out_alt[k]  = alt_win;

        // take the late samples of each lane after its register
        for (l = 0; l < ZR_LANES; l = l + 1) begin : g_lane_late
          localparam integer FIRST = 2 * l;
          localparam integer HELD_SMPS = HELD_W / ZR_SMP_W;
          localparam integer OWN = (HELD_SMPS > FIRST + ZR_NTAPS) ? ZR_NTAPS : HELD_SMPS - FIRST;

          if (OWN < ZR_NTAPS) begin : g_mix
            // verilator lint_off UNUSEDSIGNAL
            wire [SLICE_W-1:0] late_win = lane_alt_q[l] ? alt_win[LANE_STEP_W*l+:SLICE_W]
                : main_win[LANE_STEP_W*l+:SLICE_W];
            // verilator lint_on UNUSEDSIGNAL

            assign out_lane[k][SLICE_W*l+:SLICE_W] = {
              late_win[SLICE_W-1:OWN*ZR_SMP_W], lane_q[SLICE_W*l+:OWN*ZR_SMP_W]
            };
          end else begin : g_own
            assign out_lane[k][SLICE_W*l+:SLICE_W] = lane_q[SLICE_W*l+:SLICE_W];
          end
        end
      end else begin : g_held
        assign out_main[k] = main_held_q;
        assign out_alt[k]  = alt_held_q;
        assign out_lane[k] = lane_q;
      end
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
