// Overlapped window

module zr_win (
    clk,
    rst_n,
    tr_xi,
    tr_xq,
    tr_yi,
    tr_yq,
    tr_sb,
    win_xi,
    win_xq,
    win_yi,
    win_yq,
    win_sb
);

  `include "zr_params.vh"

  localparam integer SMP_BUS_W = ZR_SMPS * ZR_SMP_W;
  localparam integer WIN_BUS_W = ZR_WIN_SMPS * ZR_SMP_W;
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

  input wire [SMP_BUS_W-1:0] tr_xi;
  input wire [SMP_BUS_W-1:0] tr_xq;
  input wire [SMP_BUS_W-1:0] tr_yi;
  input wire [SMP_BUS_W-1:0] tr_yq;
  input wire [ZR_SB_W-1:0] tr_sb;

  output wire [WIN_BUS_W-1:0] win_xi;
  output wire [WIN_BUS_W-1:0] win_xq;
  output wire [WIN_BUS_W-1:0] win_yi;
  output wire [WIN_BUS_W-1:0] win_yq;
  output reg [ZR_SB_W-1:0] win_sb;

  reg [SMP_BUS_W-1:0] beat_xi_q;
  reg [SMP_BUS_W-1:0] beat_xq_q;
  reg [SMP_BUS_W-1:0] beat_yi_q;
  reg [SMP_BUS_W-1:0] beat_yq_q;
  reg [ZR_SB_W-1:0] beat_sb_q;

  reg [HELD_W-1:0] held_xi_q;
  reg [HELD_W-1:0] held_xq_q;
  reg [HELD_W-1:0] held_yi_q;
  reg [HELD_W-1:0] held_yq_q;

  wire beat_vld;
  wire next_vld;

  wire [SMP_BUS_W-1:0] beat_xi;
  wire [SMP_BUS_W-1:0] beat_xq;
  wire [SMP_BUS_W-1:0] beat_yi;
  wire [SMP_BUS_W-1:0] beat_yq;

  wire [NEXT_W-1:0] next_xi;
  wire [NEXT_W-1:0] next_xq;
  wire [NEXT_W-1:0] next_yi;
  wire [NEXT_W-1:0] next_yq;

  assign beat_vld = beat_sb_q[ZR_SB_VLD];
  assign next_vld = tr_sb[ZR_SB_VLD];

  // Zero samples of invalid beats
  assign beat_xi  = beat_vld ? beat_xi_q : {SMP_BUS_W{1'b0}};
  assign beat_xq  = beat_vld ? beat_xq_q : {SMP_BUS_W{1'b0}};
  assign beat_yi  = beat_vld ? beat_yi_q : {SMP_BUS_W{1'b0}};
  assign beat_yq  = beat_vld ? beat_yq_q : {SMP_BUS_W{1'b0}};

  assign next_xi  = next_vld ? tr_xi[NEXT_W-1:0] : {NEXT_W{1'b0}};
  assign next_xq  = next_vld ? tr_xq[NEXT_W-1:0] : {NEXT_W{1'b0}};
  assign next_yi  = next_vld ? tr_yi[NEXT_W-1:0] : {NEXT_W{1'b0}};
  assign next_yq  = next_vld ? tr_yq[NEXT_W-1:0] : {NEXT_W{1'b0}};

  // Beat register
  always @(posedge clk) begin
    beat_xi_q <= tr_xi;
    beat_xq_q <= tr_xq;
    beat_yi_q <= tr_yi;
    beat_yq_q <= tr_yq;
  end

  // Window register
  // The look-back is copied from the tail of the previous window, which
  // was gated when it was loaded, so no separate history register exists.
  always @(posedge clk) begin
    held_xi_q <= {next_xi, beat_xi, held_xi_q[TAIL_POS+:BACK_W]};
    held_xq_q <= {next_xq, beat_xq, held_xq_q[TAIL_POS+:BACK_W]};
    held_yi_q <= {next_yi, beat_yi, held_yi_q[TAIL_POS+:BACK_W]};
    held_yq_q <= {next_yq, beat_yq, held_yq_q[TAIL_POS+:BACK_W]};
  end

  // Append samples two beats ahead
  // Below five lanes the window reaches into beat b + 2, which is on tr_*
  // in the output cycle. Those samples pass through the valid gate without
  // a register to keep the unit latency at two cycles.
  generate
    if (LATE_SMPS > 0) begin : g_late
      wire [LATE_W-1:0] late_xi;
      wire [LATE_W-1:0] late_xq;
      wire [LATE_W-1:0] late_yi;
      wire [LATE_W-1:0] late_yq;

      assign late_xi = next_vld ? tr_xi[LATE_W-1:0] : {LATE_W{1'b0}};
      assign late_xq = next_vld ? tr_xq[LATE_W-1:0] : {LATE_W{1'b0}};
      assign late_yi = next_vld ? tr_yi[LATE_W-1:0] : {LATE_W{1'b0}};
      assign late_yq = next_vld ? tr_yq[LATE_W-1:0] : {LATE_W{1'b0}};

      assign win_xi  = {late_xi, held_xi_q};
      assign win_xq  = {late_xq, held_xq_q};
      assign win_yi  = {late_yi, held_yi_q};
      assign win_yq  = {late_yq, held_yq_q};
    end else begin : g_held
      assign win_xi = held_xi_q;
      assign win_xq = held_xq_q;
      assign win_yi = held_yi_q;
      assign win_yq = held_yq_q;
    end
  endgenerate

  // Delay the sideband
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_sb_q <= {ZR_SB_W{1'b0}};
      win_sb <= {ZR_SB_W{1'b0}};
    end else begin
      beat_sb_q <= tr_sb;
      win_sb <= beat_sb_q;
    end
  end

endmodule
