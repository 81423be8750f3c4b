// Blind phase search distances

module zr_cpr_metric #(
    parameter integer MSYMS = 28
) (
    clk,
    metric_re,
    metric_im,
    metric_fmt,
    metric_dist
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer TESTS = 32;
  localparam integer DIST_W = 11;
  localparam integer ADDR_W = 10;
  localparam integer TEST_SHIFT = 3;
  localparam integer COEF_W = 16;
  localparam integer TEST_COEF_W = 9;
  localparam integer PROD_W = ZR_SMP_W + TEST_COEF_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer ROT_W = 11;
  localparam integer ROT_SHIFT = 10;
  localparam integer ERR_W = 6;
  localparam integer SQ_W = 11;
  localparam signed [SUM_W-1:0] ROT_HALF = 1 <<< (ROT_SHIFT - 1);
  localparam signed [ROT_W-1:0] QAM_EDGE = 64;
  localparam signed [ROT_W-1:0] QAM_OUTER = 48;
  localparam signed [ROT_W-1:0] QAM_INNER = 16;
  localparam signed [ROT_W-1:0] QPSK_LEVEL = 36;
  localparam signed [ROT_W-1:0] ERR_MAX = 31;

  input wire clk;
  input wire [MSYMS*ZR_SMP_W-1:0] metric_re;
  input wire [MSYMS*ZR_SMP_W-1:0] metric_im;
  input wire [MSYMS-1:0] metric_fmt;
  output wire [MSYMS*TESTS*DIST_W-1:0] metric_dist;

  reg signed [ROT_W-1:0] rot_re_q[0:MSYMS*TESTS-1];
  reg signed [ROT_W-1:0] rot_im_q[0:MSYMS*TESTS-1];
  reg [MSYMS-1:0] fmt_q;
  reg [DIST_W-1:0] dist_q[0:MSYMS*TESTS-1];
  wire [TEST_COEF_W-1:0] test_cos[0:TESTS-1];
  wire [TEST_COEF_W-1:0] test_sin[0:TESTS-1];
  genvar gt;
  genvar gm;

  // slicer error of one axis, clamped to plus or minus 31
  function automatic signed [ERR_W-1:0] slice_error;
    input signed [ROT_W-1:0] value;
    input fmt;
    reg signed [ROT_W-1:0] error;
    begin
      if (fmt == ZR_FMT_16QAM[0]) begin
        if (value >= QAM_EDGE) begin
          error = value - QAM_OUTER;
        end else if (value < -QAM_EDGE) begin
          error = value + QAM_OUTER;
        end else begin
          // Subtract instead of inverting bit 4, because Verilator turns the
          // inversion into a left shift of a negative int in the C++.
          error = $signed({{(ROT_W - 5) {1'b0}}, value[4:0]}) - QAM_INNER;
        end
      end else begin
        if (value[ROT_W-1]) begin
          error = value + QPSK_LEVEL;
        end else begin
          error = value - QPSK_LEVEL;
        end
      end
      if (error > ERR_MAX) begin
        slice_error = ERR_MAX[ERR_W-1:0];
      end else if (error < -ERR_MAX) begin
        slice_error = -ERR_MAX[ERR_W-1:0];
      end else begin
        slice_error = error[ERR_W-1:0];
      end
    end
  endfunction

  // test phase coefficients rounded from the shared table
  generate
    for (gt = 0; gt < TESTS; gt = gt + 1) begin : g_coef
      wire signed [COEF_W-1:0] table_cos;
      wire signed [COEF_W-1:0] table_sin;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [COEF_W-1:0] round_cos;
      wire [COEF_W-1:0] round_sin;
      /* verilator lint_on UNUSEDSIGNAL */

      zr_sincos u_sincos (
          .sincos_phase(gt[ADDR_W-1:0] << TEST_SHIFT),
          .sincos_cos  (table_cos),
          .sincos_sin  (table_sin)
      );

      assign round_cos = table_cos + 16'd64;
      assign round_sin = table_sin + 16'd64;
      assign test_cos[gt] = round_cos[COEF_W-1:7];
      assign test_sin[gt] = round_sin[COEF_W-1:7];
    end
  endgenerate

  // rotate every scored symbol by every test phase
  generate
    for (gm = 0; gm < MSYMS; gm = gm + 1) begin : g_sym
      wire signed [ZR_SMP_W-1:0] sym_re;
      wire signed [ZR_SMP_W-1:0] sym_im;
      assign sym_re = metric_re[gm*ZR_SMP_W+:ZR_SMP_W];
      assign sym_im = metric_im[gm*ZR_SMP_W+:ZR_SMP_W];

      for (gt = 0; gt < TESTS; gt = gt + 1) begin : g_test
        wire signed [PROD_W-1:0] re_cos;
        wire signed [PROD_W-1:0] im_sin;
        wire signed [PROD_W-1:0] im_cos;
        wire signed [PROD_W-1:0] re_sin;
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [SUM_W-1:0] sum_re;
        wire signed [SUM_W-1:0] sum_im;
        /* verilator lint_on UNUSEDSIGNAL */
        wire signed [ERR_W-1:0] err_re;
        wire signed [ERR_W-1:0] err_im;
        wire signed [SQ_W-1:0] wide_re;
        wire signed [SQ_W-1:0] wide_im;
        wire [SQ_W-1:0] sq_re;
        wire [SQ_W-1:0] sq_im;

        assign re_cos = sym_re * $signed(test_cos[gt]);
        assign im_sin = sym_im * $signed(test_sin[gt]);
        assign im_cos = sym_im * $signed(test_cos[gt]);
        assign re_sin = sym_re * $signed(test_sin[gt]);
        assign sum_re = {re_cos[PROD_W-1], re_cos} + {im_sin[PROD_W-1], im_sin} + ROT_HALF;
        assign sum_im = {im_cos[PROD_W-1], im_cos} - {re_sin[PROD_W-1], re_sin} + ROT_HALF;

        always @(posedge clk) begin
          rot_re_q[gm*TESTS+gt] <= sum_re[ROT_SHIFT+ROT_W-1:ROT_SHIFT];
          rot_im_q[gm*TESTS+gt] <= sum_im[ROT_SHIFT+ROT_W-1:ROT_SHIFT];
        end

        // squared distance to the nearest point
        assign err_re  = slice_error(rot_re_q[gm*TESTS+gt], fmt_q[gm]);
        assign err_im  = slice_error(rot_im_q[gm*TESTS+gt], fmt_q[gm]);
        assign wide_re = {{(SQ_W - ERR_W) {err_re[ERR_W-1]}}, err_re};
        assign wide_im = {{(SQ_W - ERR_W) {err_im[ERR_W-1]}}, err_im};
        assign sq_re   = wide_re * wide_re;
        assign sq_im   = wide_im * wide_im;

        always @(posedge clk) begin
          dist_q[gm*TESTS+gt] <= sq_re + sq_im;
        end

        assign metric_dist[(gm*TESTS+gt)*DIST_W+:DIST_W] = dist_q[gm*TESTS+gt];
      end
    end
  endgenerate

  always @(posedge clk) begin
    fmt_q <= metric_fmt;
  end

endmodule
