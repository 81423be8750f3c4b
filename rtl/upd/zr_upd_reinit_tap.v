// Y tap products, rounding and buffer of the reinit

module zr_upd_reinit_tap (
    clk,
    rst_n,
    x_re,
    x_im,
    y_re,
    y_im,
    coef,
    step_lsb,
    out_en,
    clear,
    y_taps,
    sat_cnt
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"
  `include "zr_taps.vh"
  `include "zr_reinit.vh"

  localparam integer COEF_YX = ZR_NTAPS * ZR_FILT_YX;
  localparam integer COEF_YY = ZR_NTAPS * ZR_FILT_YY;
  localparam [IDX_W-1:0] ROUND_LSB = STEP_ROUND[IDX_W-1:0];
  localparam integer LAST_TAP_INT = ZR_NTAPS - 1;
  localparam [IDX_W-1:0] LAST_TAP = LAST_TAP_INT[IDX_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [ZR_TAP_W-1:0] x_re;
  input wire [ZR_TAP_W-1:0] x_im;
  input wire [ZR_TAP_W-1:0] y_re;
  input wire [ZR_TAP_W-1:0] y_im;
  input wire [6*CF_W-1:0] coef;
  input wire [IDX_W-1:0] step_lsb;
  input wire out_en;
  input wire clear;
  output wire [2*SLICE_W-1:0] y_taps;
  output reg [CNT_W-1:0] sat_cnt;

  // Tap products, one tap per step
  wire signed [ZR_TAP_W-1:0] xr = x_re;
  wire signed [ZR_TAP_W-1:0] xi = x_im;
  wire signed [ZR_TAP_W-1:0] yr = y_re;
  wire signed [ZR_TAP_W-1:0] yi = y_im;
  wire signed [CF_W-1:0] alpha_re = coef[0+:CF_W];
  wire signed [CF_W-1:0] alpha_im = coef[CF_W+:CF_W];
  wire signed [CF_W-1:0] beta_re = coef[2*CF_W+:CF_W];
  wire signed [CF_W-1:0] beta_im = coef[3*CF_W+:CF_W];
  wire signed [CF_W-1:0] delta_re = coef[4*CF_W+:CF_W];
  wire signed [CF_W-1:0] delta_im = coef[5*CF_W+:CF_W];

  reg signed [PROD_W-1:0] t_ar_xr;
  reg signed [PROD_W-1:0] t_ai_xi;
  reg signed [PROD_W-1:0] t_ar_xi;
  reg signed [PROD_W-1:0] t_ai_xr;
  reg signed [PROD_W-1:0] t_br_xr;
  reg signed [PROD_W-1:0] t_bi_xi;
  reg signed [PROD_W-1:0] t_br_xi;
  reg signed [PROD_W-1:0] t_bi_xr;
  reg signed [PROD_W-1:0] t_br_yr;
  reg signed [PROD_W-1:0] t_bi_yi;
  reg signed [PROD_W-1:0] t_br_yi;
  reg signed [PROD_W-1:0] t_bi_yr;
  reg signed [PROD_W-1:0] t_dr_yr;
  reg signed [PROD_W-1:0] t_di_yi;
  reg signed [PROD_W-1:0] t_dr_yi;
  reg signed [PROD_W-1:0] t_di_yr;

  always @(posedge clk) begin
    t_ar_xr <= alpha_re * xr;
    t_ai_xi <= alpha_im * xi;
    t_ar_xi <= alpha_re * xi;
    t_ai_xr <= alpha_im * xr;
    t_br_xr <= beta_re * xr;
    t_bi_xi <= beta_im * xi;
    t_br_xi <= beta_re * xi;
    t_bi_xr <= beta_im * xr;
    t_br_yr <= beta_re * yr;
    t_bi_yi <= beta_im * yi;
    t_br_yi <= beta_re * yi;
    t_bi_yr <= beta_im * yr;
    t_dr_yr <= delta_re * yr;
    t_di_yi <= delta_im * yi;
    t_dr_yi <= delta_re * yi;
    t_di_yr <= delta_im * yr;
  end

  // Sum hyy = alpha x + beta y and hyx = -(beta x + delta y)
  function automatic signed [ACC_W-1:0] ext;
    input [PROD_W-1:0] value;
    begin
      ext = {{(ACC_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  reg signed [ACC_W-1:0] s_yy_re;
  reg signed [ACC_W-1:0] s_yy_im;
  reg signed [ACC_W-1:0] s_yx_re;
  reg signed [ACC_W-1:0] s_yx_im;

  always @(posedge clk) begin
    s_yy_re <= ext(t_ar_xr) - ext(t_ai_xi) + ext(t_br_yr) - ext(t_bi_yi);
    s_yy_im <= ext(t_ar_xi) + ext(t_ai_xr) + ext(t_br_yi) + ext(t_bi_yr);
    s_yx_re <= ext(t_bi_xi) - ext(t_br_xr) + ext(t_di_yi) - ext(t_dr_yr);
    s_yx_im <= -ext(t_br_xi) - ext(t_bi_xr) - ext(t_dr_yi) - ext(t_di_yr);
  end

  // Take the tap of the rounding stage from the step, so that the step
  // arrives straight from the register of the parent
  wire [IDX_W-1:0] round_idx_raw = step_lsb - ROUND_LSB;
  wire [IDX_W-1:0] round_idx = (round_idx_raw > LAST_TAP) ? {IDX_W{1'b0}} : round_idx_raw;

  // Look up the widths of the taps in the last two stages
  wire [6:0] round_yy = COEF_YY[6:0] + {2'b00, round_idx};
  wire [6:0] round_yx = COEF_YX[6:0] + {2'b00, round_idx};
  wire [3:0] round_yy_bw = ZR_TAP_BW[4*round_yy+:4];
  wire [3:0] round_yx_bw = ZR_TAP_BW[4*round_yx+:4];

  reg [IDX_W-1:0] out_idx;
  wire [6:0] out_yy = COEF_YY[6:0] + {2'b00, out_idx};
  wire [6:0] out_yx = COEF_YX[6:0] + {2'b00, out_idx};
  wire [3:0] out_yy_bw = ZR_TAP_BW[4*out_yy+:4];
  wire [3:0] out_yx_bw = ZR_TAP_BW[4*out_yx+:4];
  wire [3:0] out_yy_int = out_yy_bw - ZR_TAP_D[4*out_yy+:4];
  wire [3:0] out_yx_int = out_yx_bw - ZR_TAP_D[4*out_yx+:4];

  // Add the rounding bias of 29 - bw fraction bits, half away from zero
  function automatic signed [ACC_W-1:0] bias_sym;
    input [ACC_W-1:0] value;
    input [3:0] bw;
    reg [SHIFT_W-1:0] shift;
    begin
      shift = ACC_FRAC[SHIFT_W-1:0] - {1'b0, bw};
      bias_sym = value + ({{(ACC_W - 1) {1'b0}}, 1'b1} <<< (shift - 1'b1))
          - {{(ACC_W - 1) {1'b0}}, value[ACC_W-1]};
    end
  endfunction

  reg signed [ACC_W-1:0] b_yy_re;
  reg signed [ACC_W-1:0] b_yy_im;
  reg signed [ACC_W-1:0] b_yx_re;
  reg signed [ACC_W-1:0] b_yx_im;

  always @(posedge clk) begin
    b_yy_re <= bias_sym(s_yy_re, round_yy_bw);
    b_yy_im <= bias_sym(s_yy_im, round_yy_bw);
    b_yx_re <= bias_sym(s_yx_re, round_yx_bw);
    b_yx_im <= bias_sym(s_yx_im, round_yx_bw);
    out_idx <= round_idx;
  end

  // Shift to the tap LSB and saturate to the stored width
  wire [ZR_TAP_W-1:0] o_yy_re;
  wire [ZR_TAP_W-1:0] o_yy_im;
  wire [ZR_TAP_W-1:0] o_yx_re;
  wire [ZR_TAP_W-1:0] o_yx_im;
  wire [3:0] o_sat;

  zr_upd_reinit_sat u_sat_yy_re (
      .value (b_yy_re),
      .bw    (out_yy_bw),
      .int_w (out_yy_int),
      .result(o_yy_re),
      .sat   (o_sat[0])
  );

  zr_upd_reinit_sat u_sat_yy_im (
      .value (b_yy_im),
      .bw    (out_yy_bw),
      .int_w (out_yy_int),
      .result(o_yy_im),
      .sat   (o_sat[1])
  );

  zr_upd_reinit_sat u_sat_yx_re (
      .value (b_yx_re),
      .bw    (out_yx_bw),
      .int_w (out_yx_int),
      .result(o_yx_re),
      .sat   (o_sat[2])
  );

  zr_upd_reinit_sat u_sat_yx_im (
      .value (b_yx_im),
      .bw    (out_yx_bw),
      .int_w (out_yx_int),
      .result(o_yx_im),
      .sat   (o_sat[3])
  );

  // Shift the finished taps into the Y buffer
  genvar tap;

  reg [ZR_TAP_W-1:0] yy_re[0:ZR_NTAPS-1];
  reg [ZR_TAP_W-1:0] yy_im[0:ZR_NTAPS-1];
  reg [ZR_TAP_W-1:0] yx_re[0:ZR_NTAPS-1];
  reg [ZR_TAP_W-1:0] yx_im[0:ZR_NTAPS-1];

  generate
    for (tap = 0; tap < ZR_NTAPS; tap = tap + 1) begin : g_out
      if (tap == ZR_NTAPS - 1) begin : g_tail
        always @(posedge clk) begin
          if (out_en) begin
            yy_re[tap] <= o_yy_re;
            yy_im[tap] <= o_yy_im;
            yx_re[tap] <= o_yx_re;
            yx_im[tap] <= o_yx_im;
          end
        end
      end else begin : g_body
        always @(posedge clk) begin
          if (out_en) begin
            yy_re[tap] <= yy_re[tap+1];
            yy_im[tap] <= yy_im[tap+1];
            yx_re[tap] <= yx_re[tap+1];
            yx_im[tap] <= yx_im[tap+1];
          end
        end
      end

      assign y_taps[ZR_COEF_W*tap+:ZR_COEF_W] = {yx_im[tap], yx_re[tap]};
      assign y_taps[SLICE_W+ZR_COEF_W*tap+:ZR_COEF_W] = {yy_im[tap], yy_re[tap]};
    end
  endgenerate

  // Count the saturated parts
  wire [CNT_W-1:0] sat_add = {{(CNT_W - 1) {1'b0}}, o_sat[0]} + {{(CNT_W - 1) {1'b0}}, o_sat[1]}
      + {{(CNT_W - 1) {1'b0}}, o_sat[2]} + {{(CNT_W - 1) {1'b0}}, o_sat[3]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_cnt <= {CNT_W{1'b0}};
    end else if (clear) begin
      sat_cnt <= {CNT_W{1'b0}};
    end else if (out_en) begin
      sat_cnt <= sat_cnt + sat_add;
    end
  end

endmodule
