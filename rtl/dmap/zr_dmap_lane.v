// Demapper, one lane

module zr_dmap_lane (
    clk,
    lane_fmt,
    lane_scale,
    lane_xi,
    lane_xq,
    lane_yi,
    lane_yq,
    lane_x_hard,
    lane_x_llr,
    lane_y_hard,
    lane_y_llr
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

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

  input wire clk;
  input wire lane_fmt;
  input wire [ZR_LLR_SCALE_W-1:0] lane_scale;
  input wire [ZR_SMP_W-1:0] lane_xi;
  input wire [ZR_SMP_W-1:0] lane_xq;
  input wire [ZR_SMP_W-1:0] lane_yi;
  input wire [ZR_SMP_W-1:0] lane_yq;
  output wire [BITS-1:0] lane_x_hard;
  output wire [BITS*ZR_LLR_W-1:0] lane_x_llr;
  output wire [BITS-1:0] lane_y_hard;
  output wire [BITS*ZR_LLR_W-1:0] lane_y_llr;

  reg [ZR_LLR_SCALE_W-1:0] scale1_q;
  wire [ZR_SMP_W-1:0] in_data[0:2*POLS-1];
  wire [BITS-1:0] hard_bus[0:POLS-1];
  wire [BITS*ZR_LLR_W-1:0] llr_bus[0:POLS-1];
  genvar gp;
  genvar ga;

  assign in_data[0] = lane_xi;
  assign in_data[1] = lane_xq;
  assign in_data[2] = lane_yi;
  assign in_data[3] = lane_yq;

  always @(posedge clk) begin
    scale1_q <= lane_scale;
  end

  // slice each axis and scale its two LLRs
  generate
    for (gp = 0; gp < POLS; gp = gp + 1) begin : g_pol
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

        assign value = in_data[2*gp+ga];
        assign wide = {{(LAM_W - ZR_SMP_W) {value[ZR_SMP_W-1]}}, value};
        assign magnitude = value[ZR_SMP_W-1] ? -wide : wide;

        // piecewise linear max-log LLRs
        always @(*) begin
          if (lane_fmt == ZR_FMT_16QAM[0]) begin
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
          amp_bit1_q <= (lane_fmt == ZR_FMT_16QAM[0])
              && (value < INNER_EDGE) && (value > -INNER_EDGE);
        end

        // multiply by the scale
        always @(posedge clk) begin
          sign_prod2_q <= sign_lam1_q * $signed({1'b0, scale1_q});
          amp_prod2_q <= amp_lam1_q * $signed({1'b0, scale1_q});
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
        assign hard_bus[gp][2*ga+:2] = hard3_q;
        assign llr_bus[gp][(2*ga)*ZR_LLR_W+:ZR_LLR_W] = sign_llr3_q;
        assign llr_bus[gp][(2*ga+1)*ZR_LLR_W+:ZR_LLR_W] = amp_llr3_q;
      end
    end
  endgenerate

  assign lane_x_hard = hard_bus[0];
  assign lane_x_llr  = llr_bus[0];
  assign lane_y_hard = hard_bus[1];
  assign lane_y_llr  = llr_bus[1];

endmodule
