// Window of one sample component

module zr_win_comp (
    clk,
    rst_n,
    comp_beat_vld,
    comp_next_vld,
    comp_sel_next,
    comp_alt_take,
    comp_alt_slot,
    comp_lane_alt,
    comp_main,
    comp_dual,
    comp_win,
    comp_alt_win,
    comp_lane_win
);

  `include "zr_params.vh"

  localparam integer SMP_BUS_W = ZR_SMPS * ZR_SMP_W;
  localparam integer WIN_BUS_W = ZR_WIN_SMPS * ZR_SMP_W;
  localparam integer SLOT_BUS_W = ZR_DUAL_SLOTS * ZR_SMP_W;
  localparam integer SLICE_W = ZR_NTAPS * ZR_SMP_W;
  localparam integer LANE_BUS_W = ZR_LANES * SLICE_W;
  localparam integer LANE_STEP_W = 2 * ZR_SMP_W;
  localparam integer SLOT_W = 5;
  localparam integer BACK_SMPS = ZR_WIN_LEAD;
  localparam integer AHEAD_SMPS = ZR_NTAPS - 2 - ZR_WIN_LEAD;
  localparam integer NEXT_SMPS = (AHEAD_SMPS < ZR_SMPS) ? AHEAD_SMPS : ZR_SMPS;
  localparam integer LATE_SMPS = AHEAD_SMPS - NEXT_SMPS;
  localparam integer BACK_W = BACK_SMPS * ZR_SMP_W;
  localparam integer NEXT_W = NEXT_SMPS * ZR_SMP_W;
  localparam integer LATE_W = LATE_SMPS * ZR_SMP_W;
  localparam integer HELD_W = WIN_BUS_W - LATE_W;
  localparam integer TAIL_POS = ZR_SMPS * ZR_SMP_W;

  input wire clk;
  input wire rst_n;
  input wire comp_beat_vld;
  input wire comp_next_vld;
  input wire comp_sel_next;
  input wire [ZR_SMPS-1:0] comp_alt_take;
  input wire [ZR_SMPS*SLOT_W-1:0] comp_alt_slot;
  input wire [ZR_LANES-1:0] comp_lane_alt;
  input wire [SMP_BUS_W-1:0] comp_main;
  input wire [SLOT_BUS_W-1:0] comp_dual;
  output wire [WIN_BUS_W-1:0] comp_win;
  output wire [WIN_BUS_W-1:0] comp_alt_win;
  output wire [LANE_BUS_W-1:0] comp_lane_win;

  reg in_beat_vld;
  reg in_next_vld;
  reg in_sel_next;
  reg [ZR_SMPS-1:0] in_alt_take;
  reg [ZR_LANES-1:0] in_lane_alt;
  reg [ZR_SMPS*SLOT_W-1:0] in_alt_slot;
  reg [SMP_BUS_W-1:0] in_main;
  reg [SLOT_BUS_W-1:0] in_dual;
  wire [SMP_BUS_W-1:0] alt_in;
  reg [SMP_BUS_W-1:0] main_beat_q;
  reg [SMP_BUS_W-1:0] alt_beat_q;
  reg [HELD_W-1:0] main_held_q;
  reg [HELD_W-1:0] alt_held_q;
  wire [SMP_BUS_W-1:0] main_beat = in_beat_vld ? main_beat_q : {SMP_BUS_W{1'b0}};
  wire [SMP_BUS_W-1:0] alt_beat = in_beat_vld ? alt_beat_q : {SMP_BUS_W{1'b0}};
  wire [NEXT_W-1:0] main_next = in_next_vld ? in_main[NEXT_W-1:0] : {NEXT_W{1'b0}};
  wire [NEXT_W-1:0] alt_next = in_next_vld ? alt_in[NEXT_W-1:0] : {NEXT_W{1'b0}};

  genvar l;

  // Input register
  // Every input is registered before the alternate-sample select, so no
  // path runs from a port of the tile into the window logic.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_beat_vld <= 1'b0;
      in_next_vld <= 1'b0;
      in_sel_next <= 1'b0;
      in_alt_take <= {ZR_SMPS{1'b0}};
      in_lane_alt <= {ZR_LANES{1'b0}};
    end else begin
      in_beat_vld <= comp_beat_vld;
      in_next_vld <= comp_next_vld;
      in_sel_next <= comp_sel_next;
      in_alt_take <= comp_alt_take;
      in_lane_alt <= comp_lane_alt;
    end
  end

  always @(posedge clk) begin
    in_alt_slot <= comp_alt_slot;
    in_main <= comp_main;
    in_dual <= comp_dual;
  end

  // Replace the samples of the alternate range
  generate
    for (l = 0; l < ZR_SMPS; l = l + 1) begin : g_pick
      zr_win_pick u_pick (
          .pick_take(in_alt_take[l]),
          .pick_slot(in_alt_slot[SLOT_W*l+:SLOT_W]),
          .pick_main(in_main[ZR_SMP_W*l+:ZR_SMP_W]),
          .pick_dual(in_dual),
          .pick_smp (alt_in[ZR_SMP_W*l+:ZR_SMP_W])
      );
    end
  endgenerate

  // Beat registers
  always @(posedge clk) begin
    main_beat_q <= in_main;
    alt_beat_q  <= alt_in;
  end

  wire [HELD_W-1:0] alt_held_next = {alt_next, alt_beat, alt_held_q[TAIL_POS+:BACK_W]};
  wire [HELD_W-1:0] main_held_next = in_sel_next ? alt_held_next
      : {main_next, main_beat, main_held_q[TAIL_POS+:BACK_W]};
  wire [WIN_BUS_W-1:0] alt_wide = {{LATE_W{1'b0}}, alt_held_next};
  wire [WIN_BUS_W-1:0] main_wide = {{LATE_W{1'b0}}, main_held_next};
  // Below five lanes the late samples of the last lanes bypass this
  // register, so its top bits are unused there.
  // verilator lint_off UNUSEDSIGNAL
  wire [LANE_BUS_W-1:0] lane_q;
  // verilator lint_on UNUSEDSIGNAL

  // Window registers
  // The look-back is copied from the tail of the previous window, which
  // was gated when it was loaded. The main window takes the alternate
  // one whole on the beats after the commit beat, tail included, because
  // their look-back can reach into the alternate range.
  always @(posedge clk) begin
    alt_held_q  <= alt_held_next;
    main_held_q <= main_held_next;
  end

  // Select each lane window before its register
  // On the commit beat the lanes from the commit offset on read the
  // alternate window. Selecting here spares zr_mimo a multiplexer on
  // every sample input, behind a select that fans out to all of them.
  generate
    for (l = 0; l < ZR_LANES; l = l + 1) begin : g_lane
      zr_win_lane u_lane (
          .clk          (clk),
          .lane_alt     (in_lane_alt[l]),
          .lane_main_win(main_wide[LANE_STEP_W*l+:SLICE_W]),
          .lane_alt_win (alt_wide[LANE_STEP_W*l+:SLICE_W]),
          .lane_win     (lane_q[SLICE_W*l+:SLICE_W])
      );
    end
  endgenerate

  // Append samples two beats ahead
  // Below five lanes the window reaches into beat b + 2, which is in the
  // input register in the output cycle. Those samples pass from there
  // through the valid gate without a further register, to keep the unit
  // latency at three cycles.
  generate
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
          sel_q <= in_sel_next;
          lane_alt_q <= in_lane_alt;
        end
      end

      wire [LATE_W-1:0] main_late = in_next_vld ? in_main[LATE_W-1:0] : {LATE_W{1'b0}};
      wire [LATE_W-1:0] alt_late = in_next_vld ? alt_in[LATE_W-1:0] : {LATE_W{1'b0}};
      wire [WIN_BUS_W-1:0] main_win = {sel_q ? alt_late : main_late, main_held_q};
      wire [WIN_BUS_W-1:0] alt_win = {alt_late, alt_held_q};

      assign comp_win = main_win;
      assign comp_alt_win = alt_win;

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

          assign comp_lane_win[SLICE_W*l+:SLICE_W] = {
            late_win[SLICE_W-1:OWN*ZR_SMP_W], lane_q[SLICE_W*l+:OWN*ZR_SMP_W]
          };
        end else begin : g_own
          assign comp_lane_win[SLICE_W*l+:SLICE_W] = lane_q[SLICE_W*l+:SLICE_W];
        end
      end
    end else begin : g_held
      assign comp_win = main_held_q;
      assign comp_alt_win = alt_held_q;
      assign comp_lane_win = lane_q;
    end
  endgenerate

endmodule
