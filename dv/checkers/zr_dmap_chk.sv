// zr_dmap invariants

module zr_dmap_chk (
    clk,
    rst_n,
    cpr_sb,
    fec_vld,
    fec_idx,
    fec_x_llr,
    fec_y_llr,
    dmap_sb
);

  `include "zr_params.vh"

  localparam integer LLR_BUS_W = ZR_LANES * ZR_HARD_W * ZR_LLR_W;
  localparam logic [ZR_IDX_W-1:0] BEAT_SYMS = ZR_IDX_W'(ZR_LANES);
  localparam logic [ZR_IDX_W-1:0] NO_SYMS = '0;

  input logic clk;
  input logic rst_n;
  input logic [ZR_SB_W-1:0] cpr_sb;
  input logic fec_vld;
  input logic [ZR_IDX_W-1:0] fec_idx;
  input logic [LLR_BUS_W-1:0] fec_x_llr;
  input logic [LLR_BUS_W-1:0] fec_y_llr;
  input logic [ZR_SB_W-1:0] dmap_sb;

  // Wait for the first reset
  // At the top level rst_n comes from the reset synchronizer, whose flops
  // hold random values until the first clock edge of a run from random
  // initial state. The checks start one edge after an edge that met rst_n
  // low, and the flag is cleared by an initial block, not by rst_n.
  bit rst_seen;

  initial rst_seen = 1'b0;

  always @(posedge clk) if (!rst_n) rst_seen <= 1'b1;

  int unsigned since_reset;
  logic no_min_llr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  // no LLR reads -32
  always_comb begin
    no_min_llr = 1'b1;
    for (int i = 0; i < ZR_LANES * ZR_HARD_W; i++) begin
      if (fec_x_llr[ZR_LLR_W*i+:ZR_LLR_W] == 6'b100000) no_min_llr = 1'b0;
      if (fec_y_llr[ZR_LLR_W*i+:ZR_LLR_W] == 6'b100000) no_min_llr = 1'b0;
    end
  end

  // the sideband leaves exactly ZR_LAT_DMAP cycles after it arrived
  sb_delay :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      since_reset >= ZR_LAT_DMAP |-> dmap_sb == $past(
      cpr_sb, ZR_LAT_DMAP
  ));

  // once high, the valid stays high until reset
  vld_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) $past(fec_vld) |-> fec_vld);

  // the valid rises with the first valid beat
  vld_rise :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) !$past(
      fec_vld
  ) && since_reset > 0 |-> fec_vld == dmap_sb[ZR_SB_VLD]);

  // the index advances by one beat after every valid beat
  idx_step :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) since_reset > 1 |-> fec_idx == $past(
      fec_idx
  ) + ($past(
      dmap_sb[ZR_SB_VLD]
  ) ? BEAT_SYMS : NO_SYMS));

  llr_range :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) fec_vld |-> no_min_llr);

endmodule

bind zr_dmap zr_dmap_chk u_dmap_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .cpr_sb   (cpr_sb),
    .fec_vld  (fec_vld),
    .fec_idx  (fec_idx),
    .fec_x_llr(fec_x_llr),
    .fec_y_llr(fec_y_llr),
    .dmap_sb  (dmap_sb)
);
