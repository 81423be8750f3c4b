// Complex rotation by a table phase

module zr_derot (
    clk,
    derot_re,
    derot_im,
    derot_cos,
    derot_sin,
    derot_out_re,
    derot_out_im
);

  `include "zr_params.vh"

  localparam integer COEF_W = 16;
  localparam integer COEF_FRAC = 14;
  localparam integer PROD_W = ZR_SMP_W + COEF_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer SHIFT_W = SUM_W - COEF_FRAC;
  localparam signed [SUM_W-1:0] HALF = 1 <<< (COEF_FRAC - 1);
  localparam signed [SHIFT_W-1:0] SMP_MAX = (1 <<< (ZR_SMP_W - 1)) - 1;
  localparam signed [SHIFT_W-1:0] SMP_MIN = -(1 <<< (ZR_SMP_W - 1));

  input wire clk;
  input signed [ZR_SMP_W-1:0] derot_re;
  input signed [ZR_SMP_W-1:0] derot_im;
  input signed [COEF_W-1:0] derot_cos;
  input signed [COEF_W-1:0] derot_sin;
  output reg signed [ZR_SMP_W-1:0] derot_out_re;
  output reg signed [ZR_SMP_W-1:0] derot_out_im;

  reg signed  [ PROD_W-1:0] re_cos_q;
  reg signed  [ PROD_W-1:0] im_sin_q;
  reg signed  [ PROD_W-1:0] im_cos_q;
  reg signed  [ PROD_W-1:0] re_sin_q;
  wire signed [  SUM_W-1:0] sum_re;
  wire signed [  SUM_W-1:0] sum_im;
  // the fraction bits below the rounding point are dropped on purpose
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  SUM_W-1:0] round_re;
  wire signed [  SUM_W-1:0] round_im;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SHIFT_W-1:0] shift_re;
  wire signed [SHIFT_W-1:0] shift_im;

  // multiply by cos - j sin
  always @(posedge clk) begin
    re_cos_q <= derot_re * derot_cos;
    im_sin_q <= derot_im * derot_sin;
    im_cos_q <= derot_im * derot_cos;
    re_sin_q <= derot_re * derot_sin;
  end

  // add and round half up
  assign sum_re   = {re_cos_q[PROD_W-1], re_cos_q} + {im_sin_q[PROD_W-1], im_sin_q};
  assign sum_im   = {im_cos_q[PROD_W-1], im_cos_q} - {re_sin_q[PROD_W-1], re_sin_q};
  assign round_re = sum_re + HALF;
  assign round_im = sum_im + HALF;
  assign shift_re = round_re[SUM_W-1:COEF_FRAC];
  assign shift_im = round_im[SUM_W-1:COEF_FRAC];

  // saturate to Q2.9
  always @(posedge clk) begin
    if (shift_re > SMP_MAX) begin
      derot_out_re <= SMP_MAX[ZR_SMP_W-1:0];
    end else if (shift_re < SMP_MIN) begin
      derot_out_re <= SMP_MIN[ZR_SMP_W-1:0];
    end else begin
      derot_out_re <= shift_re[ZR_SMP_W-1:0];
    end
    if (shift_im > SMP_MAX) begin
      derot_out_im <= SMP_MAX[ZR_SMP_W-1:0];
    end else if (shift_im < SMP_MIN) begin
      derot_out_im <= SMP_MIN[ZR_SMP_W-1:0];
    end else begin
      derot_out_im <= shift_im[ZR_SMP_W-1:0];
    end
  end

endmodule
