// Window delay and slot windows of the tap update

module zr_upd_win (
    clk,
    rst_n,
    win_xi,
    win_xq,
    win_yi,
    win_yq,
    win_sb,
    win_alt_xi,
    win_alt_xq,
    win_alt_yi,
    win_alt_yq,
    slot_xi_q,
    slot_xq_q,
    slot_yi_q,
    slot_yq_q
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"
  `include "zr_slot_fn.vh"

  localparam integer WIN_BUS_W = ZR_WIN_SMPS * ZR_SMP_W;
  localparam integer SLOT_W = ZR_NTAPS * ZR_SMP_W;
  localparam integer SLOT_BUS_W = ZR_UPD_LANES * SLOT_W;
  localparam integer SMP_DLY = ZR_LAT_MIMO + ZR_LAT_ERR;

  input wire clk;
  input wire rst_n;
  input wire [WIN_BUS_W-1:0] win_xi;
  input wire [WIN_BUS_W-1:0] win_xq;
  input wire [WIN_BUS_W-1:0] win_yi;
  input wire [WIN_BUS_W-1:0] win_yq;
  // Only the commit marker and offset of the window sideband are used.
  // verilator lint_off UNUSEDSIGNAL
  input wire [ZR_SB_W-1:0] win_sb;
  // verilator lint_on UNUSEDSIGNAL
  input wire [WIN_BUS_W-1:0] win_alt_xi;
  input wire [WIN_BUS_W-1:0] win_alt_xq;
  input wire [WIN_BUS_W-1:0] win_alt_yi;
  input wire [WIN_BUS_W-1:0] win_alt_yq;
  output reg [SLOT_BUS_W-1:0] slot_xi_q;
  output reg [SLOT_BUS_W-1:0] slot_xq_q;
  output reg [SLOT_BUS_W-1:0] slot_yi_q;
  output reg [SLOT_BUS_W-1:0] slot_yq_q;

  // Delay the window to one cycle before its errors
  // The line is one wide register rather than an array, because synthesis
  // would take an array for a memory, which it refuses at 52 lanes.
  localparam integer LINE_W = WIN_BUS_W * (SMP_DLY - 1);
  localparam integer LAST_POS = WIN_BUS_W * (SMP_DLY - 2);
  reg [LINE_W-1:0] dly_xi;
  reg [LINE_W-1:0] dly_xq;
  reg [LINE_W-1:0] dly_yi;
  reg [LINE_W-1:0] dly_yq;

  // Hold the alternate window of the commit beat
  // One register is enough because commits are further apart than the
  // window delay, which the shadow-bank lock guarantees.
  reg [WIN_BUS_W-1:0] alt_xi_q;
  reg [WIN_BUS_W-1:0] alt_xq_q;
  reg [WIN_BUS_W-1:0] alt_yi_q;
  reg [WIN_BUS_W-1:0] alt_yq_q;

  always @(posedge clk) begin
    if (win_sb[ZR_SB_CMT]) begin
      alt_xi_q <= win_alt_xi;
      alt_xq_q <= win_alt_xq;
      alt_yi_q <= win_alt_yi;
      alt_yq_q <= win_alt_yq;
    end
  end

  integer stage;

  always @(posedge clk) begin
    dly_xi <= {dly_xi[LAST_POS-1:0], win_xi};
    dly_xq <= {dly_xq[LAST_POS-1:0], win_xq};
    dly_yi <= {dly_yi[LAST_POS-1:0], win_yi};
    dly_yq <= {dly_yq[LAST_POS-1:0], win_yq};
  end

  // Delay the commit marker of the window with it
  reg [ZR_OFF_W:0] mark_line[0:SMP_DLY-2];
  wire mark_cmt = mark_line[SMP_DLY-2][ZR_OFF_W];
  wire [ZR_OFF_W-1:0] mark_off = mark_line[SMP_DLY-2][ZR_OFF_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < SMP_DLY - 1; stage = stage + 1) begin
        mark_line[stage] <= {(ZR_OFF_W + 1) {1'b0}};
      end
    end else begin
      mark_line[0] <= {win_sb[ZR_SB_VLD] & win_sb[ZR_SB_CMT], win_sb[ZR_SB_OFF_LSB+:ZR_OFF_W]};
      for (stage = 1; stage < SMP_DLY - 1; stage = stage + 1) begin
        mark_line[stage] <= mark_line[stage-1];
      end
    end
  end

  // Select the window of each update slot before its last register
  // On the commit beat the slots from the commit offset on take the
  // alternate window. The selection is decided a cycle ahead from the
  // delayed marker, so the slices get a ready window when the errors of
  // the beat arrive, as slot_new would select it from err_sb.

  genvar slot;

  generate
    for (slot = 0; slot < ZR_UPD_LANES; slot = slot + 1) begin : g_slot_win
      localparam integer LANE = slot_lane(slot);
      localparam integer FIRST = 2 * LANE * ZR_SMP_W;
      localparam [ZR_OFF_W-1:0] LANE_OFF = LANE[ZR_OFF_W-1:0];
      wire pick = mark_cmt & (LANE_OFF >= mark_off);

      always @(posedge clk) begin
        slot_xi_q[SLOT_W*slot+:SLOT_W] <= pick ? alt_xi_q[FIRST+:SLOT_W]
            : dly_xi[LAST_POS+FIRST+:SLOT_W];
        slot_xq_q[SLOT_W*slot+:SLOT_W] <= pick ? alt_xq_q[FIRST+:SLOT_W]
            : dly_xq[LAST_POS+FIRST+:SLOT_W];
        slot_yi_q[SLOT_W*slot+:SLOT_W] <= pick ? alt_yi_q[FIRST+:SLOT_W]
            : dly_yi[LAST_POS+FIRST+:SLOT_W];
        slot_yq_q[SLOT_W*slot+:SLOT_W] <= pick ? alt_yq_q[FIRST+:SLOT_W]
            : dly_yq[LAST_POS+FIRST+:SLOT_W];
      end
    end
  endgenerate

endmodule
