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
  localparam integer POLS = 2;
  localparam integer AXES = 2;
  localparam integer BITS = ZR_HARD_W;
  localparam integer LAM_W = 16;
  localparam integer PROD_W = LAM_W + ZR_LLR_SCALE_W;
  localparam integer LLR_SHIFT = 11;
  localparam integer SHIFT_W = PROD_W - LLR_SHIFT;
  localparam signed [ZR_SMP_W-1:0] INNER_EDGE = 256;
  localparam signed [LAM_W-1:0] OUTER_OFFSET = 1024;
  localparam signed [PROD_W-1:0] LLR_HALF = 1 <<< (LLR_SHIFT - 1);
  localparam signed [SHIFT_W-1:0] LLR_MAX = 31;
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
  reg [ZR_LLR_SCALE_W-1:0] scale1_q[0:ZR_LANES-1];
  reg [ZR_SB_W-1:0] sb_q[0:ZR_LAT_DMAP-1];
  reg [HALF_W-1:0] count_low_q;
  reg count_carry_q;
  reg [HALF_W-1:0] count_high_q;
  reg [HALF_W-1:0] index_low_q;
  wire [ZR_OFF_W-1:0] cmt_off;
  wire [SYM_BUS_W-1:0] in_data[0:2*POLS-1];
  wire [HARD_BUS_W-1:0] hard_bus[0:POLS-1];
  wire [LLR_BUS_W-1:0] llr_bus[0:POLS-1];
  integer stage;
  genvar gp;
  genvar gj;
  genvar ga;

  assign in_data[0] = cpr_xi;
  assign in_data[1] = cpr_xq;
  assign in_data[2] = cpr_yi;
  assign in_data[3] = cpr_yq;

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

  always @(posedge clk) begin : scale1_seq
    integer j;
    for (j = 0; j < ZR_LANES; j = j + 1) begin
      scale1_q[j] <= lane_scale[j];
    end
  end

  // slice each axis and scale its two LLRs
  generate
    for (gp = 0; gp < POLS; gp = gp + 1) begin : g_pol
      for (gj = 0; gj < ZR_LANES; gj = gj + 1) begin : g_lane
        for (ga = 0; ga < AXES; ga = ga + 1) begin : g_axis
          wire signed [ZR_SMP_W-1:0] value;
          wire signed [LAM_W-1:0] wide;
          wire signed [LAM_W-1:0] magnitude;
          reg signed [LAM_W-1:0] sign_lam;
          reg signed [LAM_W-1:0] amp_lam;
          reg signed [LAM_W-1:0] sign_lam1_q;
          reg signed [LAM_W-1:0] amp_lam1_q;
          reg sign_bit1_q;
          reg amp_bit1_q;
          reg signed [PROD_W-1:0] sign_prod2_q;
          reg signed [PROD_W-1:0] amp_prod2_q;
          reg [1:0] hard2_q;
          /* verilator lint_off UNUSEDSIGNAL */
          wire signed [PROD_W-1:0] sign_round;
          wire signed [PROD_W-1:0] amp_round;
          /* verilator lint_on UNUSEDSIGNAL */
          wire signed [SHIFT_W-1:0] sign_shift;
          wire signed [SHIFT_W-1:0] amp_shift;
          reg signed [ZR_LLR_W-1:0] sign_llr3_q;
          reg signed [ZR_LLR_W-1:0] amp_llr3_q;
          reg [1:0] hard3_q;

          assign value = in_data[2*gp+ga][gj*ZR_SMP_W+:ZR_SMP_W];
          assign wide = {{(LAM_W - ZR_SMP_W) {value[ZR_SMP_W-1]}}, value};
          assign magnitude = value[ZR_SMP_W-1] ? -wide : wide;

          // piecewise linear max-log LLRs
          always @(*) begin
            if (lane_fmt[gj] == ZR_FMT_16QAM[0]) begin
              if (value > INNER_EDGE) begin
                sign_lam = (wide <<< 3) - OUTER_OFFSET;
              end else if (value < -INNER_EDGE) begin
                sign_lam = (wide <<< 3) + OUTER_OFFSET;
              end else begin
                sign_lam = wide <<< 2;
              end
              amp_lam = (magnitude <<< 2) - OUTER_OFFSET;
            end else begin
              sign_lam = (wide <<< 3) + wide;
              amp_lam  = {LAM_W{1'b0}};
            end
          end

          always @(posedge clk) begin
            sign_lam1_q <= sign_lam;
            amp_lam1_q <= amp_lam;
            sign_bit1_q <= value[ZR_SMP_W-1];
            amp_bit1_q <= (lane_fmt[gj] == ZR_FMT_16QAM[0])
                && (value < INNER_EDGE) && (value > -INNER_EDGE);
          end

          // multiply by the scale
          always @(posedge clk) begin
            sign_prod2_q <= sign_lam1_q * $signed({1'b0, scale1_q[gj]});
            amp_prod2_q <= amp_lam1_q * $signed({1'b0, scale1_q[gj]});
            hard2_q <= {amp_bit1_q, sign_bit1_q};
          end

          // round half up and saturate to plus or minus 31
          assign sign_round = sign_prod2_q + LLR_HALF;
          assign amp_round  = amp_prod2_q + LLR_HALF;
          assign sign_shift = sign_round[PROD_W-1:LLR_SHIFT];
          assign amp_shift  = amp_round[PROD_W-1:LLR_SHIFT];

          always @(posedge clk) begin
            if (sign_shift > LLR_MAX) begin
              sign_llr3_q <= LLR_MAX[ZR_LLR_W-1:0];
            end else if (sign_shift < -LLR_MAX) begin
              sign_llr3_q <= -LLR_MAX[ZR_LLR_W-1:0];
            end else begin
              sign_llr3_q <= sign_shift[ZR_LLR_W-1:0];
            end
            if (amp_shift > LLR_MAX) begin
              amp_llr3_q <= LLR_MAX[ZR_LLR_W-1:0];
            end else if (amp_shift < -LLR_MAX) begin
              amp_llr3_q <= -LLR_MAX[ZR_LLR_W-1:0];
            end else begin
              amp_llr3_q <= amp_shift[ZR_LLR_W-1:0];
            end
            hard3_q <= hard2_q;
          end

          // bit 2a is the sign and bit 2a + 1 the amplitude of axis a
          assign hard_bus[gp][gj*BITS+2*ga+:2] = hard3_q;
          assign llr_bus[gp][(gj*BITS+2*ga)*ZR_LLR_W+:ZR_LLR_W] = sign_llr3_q;
          assign llr_bus[gp][(gj*BITS+2*ga+1)*ZR_LLR_W+:ZR_LLR_W] = amp_llr3_q;
        end
      end
    end
  endgenerate

  assign fec_x_hard = hard_bus[0];
  assign fec_x_llr  = llr_bus[0];
  assign fec_y_hard = hard_bus[1];
  assign fec_y_llr  = llr_bus[1];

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
