// Demapper and FEC port

module zr_dmap (
    clk,
    rst_n,
    cpr_xi,
    cpr_xq,
    cpr_yi,
    cpr_yq,
    cpr_sb,
    csr_fmt,
    csr_llr_scale,
    csr_llr_auto,
    mon_llr_scale,
    mon_llr_scale_cmt,
    fec_vld,
    fec_idx,
    fec_x_hard,
    fec_x_llr,
    fec_y_hard,
    fec_y_llr,
    dmap_sb
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer SYM_BUS_W = ZR_LANES * ZR_SMP_W;
  localparam integer HARD_BUS_W = ZR_LANES * ZR_HARD_W;
  localparam integer LLR_BUS_W = ZR_LANES * ZR_HARD_W * ZR_LLR_W;
  localparam integer BITS = ZR_HARD_W;
  localparam integer HALF_W = ZR_IDX_W / 2;
  localparam [HALF_W-1:0] BEAT_SYMS = ZR_LANES;

  input wire clk;
  input wire rst_n;
  input wire [SYM_BUS_W-1:0] cpr_xi;
  input wire [SYM_BUS_W-1:0] cpr_xq;
  input wire [SYM_BUS_W-1:0] cpr_yi;
  input wire [SYM_BUS_W-1:0] cpr_yq;
  input wire [ZR_SB_W-1:0] cpr_sb;
  input wire csr_fmt;
  input wire [ZR_LLR_SCALE_W-1:0] csr_llr_scale;
  input wire csr_llr_auto;
  input wire [ZR_LLR_SCALE_W-1:0] mon_llr_scale;
  input wire [ZR_LLR_SCALE_W-1:0] mon_llr_scale_cmt;
  output reg fec_vld;
  output wire [ZR_IDX_W-1:0] fec_idx;
  output wire [HARD_BUS_W-1:0] fec_x_hard;
  output wire [LLR_BUS_W-1:0] fec_x_llr;
  output wire [HARD_BUS_W-1:0] fec_y_hard;
  output wire [LLR_BUS_W-1:0] fec_y_llr;
  output wire [ZR_SB_W-1:0] dmap_sb;

  reg active_fmt_q;
  reg [ZR_LLR_SCALE_W-1:0] active_scale_q;
  reg active_auto_q;
  reg [ZR_LANES-1:0] lane_fmt;
  reg [ZR_LLR_SCALE_W-1:0] lane_scale[0:ZR_LANES-1];
  reg [ZR_SB_W-1:0] sb_q[0:ZR_LAT_DMAP-1];
  reg [HALF_W-1:0] count_low_q;
  reg count_carry_q;
  reg [HALF_W-1:0] count_high_q;
  reg [HALF_W-1:0] index_low_q;
  wire [ZR_OFF_W-1:0] cmt_off;
  integer stage;
  genvar gj;

  // select the format and scale per lane on the commit beat
  assign cmt_off = cpr_sb[ZR_SB_OFF_LSB+:ZR_OFF_W];

  always @(*) begin : lane_fmt_comb
    integer j;
    for (j = 0; j < ZR_LANES; j = j + 1) begin
      if (cpr_sb[ZR_SB_CMT] && j >= cmt_off) begin
        lane_fmt[j]   = csr_fmt;
        lane_scale[j] = csr_llr_auto ? mon_llr_scale_cmt : csr_llr_scale;
      end else begin
        lane_fmt[j]   = active_fmt_q;
        lane_scale[j] = active_auto_q ? mon_llr_scale : active_scale_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_fmt_q   <= ZR_RST_FMT[0];
      active_scale_q <= ZR_RST_LLR_SCALE[ZR_LLR_SCALE_W-1:0];
      active_auto_q  <= ZR_RST_LLR_AUTO[0];
    end else if (cpr_sb[ZR_SB_CMT]) begin
      active_fmt_q   <= csr_fmt;
      active_scale_q <= csr_llr_scale;
      active_auto_q  <= csr_llr_auto;
    end
  end

  // demap each lane
  generate
    for (gj = 0; gj < ZR_LANES; gj = gj + 1) begin : g_lane
      zr_dmap_lane u_lane (
          .clk        (clk),
          .lane_fmt   (lane_fmt[gj]),
          .lane_scale (lane_scale[gj]),
          .lane_xi    (cpr_xi[gj*ZR_SMP_W+:ZR_SMP_W]),
          .lane_xq    (cpr_xq[gj*ZR_SMP_W+:ZR_SMP_W]),
          .lane_yi    (cpr_yi[gj*ZR_SMP_W+:ZR_SMP_W]),
          .lane_yq    (cpr_yq[gj*ZR_SMP_W+:ZR_SMP_W]),
          .lane_x_hard(fec_x_hard[gj*BITS+:BITS]),
          .lane_x_llr (fec_x_llr[gj*BITS*ZR_LLR_W+:BITS*ZR_LLR_W]),
          .lane_y_hard(fec_y_hard[gj*BITS+:BITS]),
          .lane_y_llr (fec_y_llr[gj*BITS*ZR_LLR_W+:BITS*ZR_LLR_W])
      );
    end
  endgenerate

  // delay the sideband and raise the valid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < ZR_LAT_DMAP; stage = stage + 1) begin
        sb_q[stage] <= {ZR_SB_W{1'b0}};
      end
      fec_vld <= 1'b0;
    end else begin
      sb_q[0] <= cpr_sb;
      for (stage = 1; stage < ZR_LAT_DMAP; stage = stage + 1) begin
        sb_q[stage] <= sb_q[stage-1];
      end
      fec_vld <= fec_vld || sb_q[ZR_LAT_DMAP-2][ZR_SB_VLD];
    end
  end

  // Count the symbols in two halves. The high half takes the carry one
  // cycle late, and the delayed low half meets it, so no 64-bit add is
  // needed in one cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_low_q   <= {HALF_W{1'b0}};
      count_carry_q <= 1'b0;
      count_high_q  <= {HALF_W{1'b0}};
      index_low_q   <= {HALF_W{1'b0}};
    end else begin
      if (sb_q[ZR_LAT_DMAP-2][ZR_SB_VLD]) begin
        {count_carry_q, count_low_q} <= {1'b0, count_low_q} + {1'b0, BEAT_SYMS};
      end else begin
        count_carry_q <= 1'b0;
      end
      count_high_q <= count_high_q + {{(HALF_W - 1) {1'b0}}, count_carry_q};
      index_low_q  <= count_low_q;
    end
  end

  assign fec_idx = {count_high_q, index_low_q};

  assign dmap_sb = sb_q[ZR_LAT_DMAP-1];

endmodule
