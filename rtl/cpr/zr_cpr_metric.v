// Blind phase search distances of one symbol

module zr_cpr_metric (
    clk,
    metric_re,
    metric_im,
    metric_fmt,
    metric_dist
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer TESTS = 32;
  localparam integer COEFS = TESTS + 1;
  localparam integer DIST_W = 11;
  localparam integer ADDR_W = 10;
  localparam integer TEST_SHIFT = 3;
  localparam integer COEF_W = 16;
  localparam integer TEST_COEF_W = 9;
  localparam integer IN_W = 9;
  localparam integer IN_SHIFT = 3;
  localparam integer WIDE_W = ZR_SMP_W + 1;
  localparam integer PROD_W = IN_W + TEST_COEF_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer ROT_W = 11;
  localparam integer ROT_SHIFT = 7;
  localparam integer ERR_W = 6;
  localparam integer SQ_W = 10;
  localparam signed [WIDE_W-1:0] IN_HALF = 1 <<< (IN_SHIFT - 1);
  localparam signed [WIDE_W-IN_SHIFT-1:0] IN_MAX = (1 <<< (IN_W - 1)) - 1;
  localparam signed [SUM_W-1:0] ROT_HALF = 1 <<< (ROT_SHIFT - 1);
  localparam signed [ROT_W-1:0] QAM_EDGE = 64;
  localparam signed [ROT_W-1:0] QAM_OUTER = 48;
  localparam signed [ROT_W-1:0] QAM_INNER = 16;
  localparam signed [ROT_W-1:0] QPSK_LEVEL = 36;
  localparam signed [ROT_W-1:0] ERR_MAX = 31;

  input wire clk;
  input wire [ZR_SMP_W-1:0] metric_re;
  input wire [ZR_SMP_W-1:0] metric_im;
  input wire metric_fmt;
  output wire [TESTS*DIST_W-1:0] metric_dist;

  reg [ZR_SMP_W-1:0] in_re_q;
  reg [ZR_SMP_W-1:0] in_im_q;
  reg fmt_in_q;
  reg signed [ROT_W-1:0] rot_re_q[0:TESTS-1];
  reg signed [ROT_W-1:0] rot_im_q[0:TESTS-1];
  reg fmt_q;
  reg [DIST_W-1:0] dist_q[0:TESTS-1];
  wire [TEST_COEF_W-1:0] coef[0:COEFS-1];
  wire signed [IN_W-1:0] sym_re;
  wire signed [IN_W-1:0] sym_im;
  wire signed [PROD_W-1:0] re_coef[0:COEFS-1];
  wire signed [PROD_W-1:0] im_coef[0:COEFS-1];
  genvar gc;
  genvar gt;

  // round a sample to 6 fraction bits and saturate to 9 bits
  function automatic signed [IN_W-1:0] round_input;
    input signed [ZR_SMP_W-1:0] value;
    // the fraction bits below the rounding point are dropped on purpose
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [WIDE_W-1:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    reg signed [WIDE_W-IN_SHIFT-1:0] shifted;
    begin
      sum = {value[ZR_SMP_W-1], value} + IN_HALF;
      shifted = sum[WIDE_W-1:IN_SHIFT];
      if (shifted > IN_MAX) begin
        round_input = IN_MAX[IN_W-1:0];
      end else begin
        round_input = shifted[IN_W-1:0];
      end
    end
  endfunction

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

  // Round the shared table to 8 bits. Coefficient k is the cosine of k/128
  // turn, so the sine of test phase t is coefficient 32 - t.
  generate
    for (gc = 0; gc < COEFS; gc = gc + 1) begin : g_coef
      wire signed [COEF_W-1:0] table_cos;
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [COEF_W-1:0] table_sin;
      wire [COEF_W-1:0] round_cos;
      /* verilator lint_on UNUSEDSIGNAL */

      zr_sincos u_sincos (
          .sincos_phase(gc[ADDR_W-1:0] << TEST_SHIFT),
          .sincos_cos  (table_cos),
          .sincos_sin  (table_sin)
      );

      assign round_cos = table_cos + 16'd64;
      assign coef[gc]  = round_cos[COEF_W-1:7];
    end
  endgenerate

  // Register the symbol and its format
  always @(posedge clk) begin
    in_re_q  <= metric_re;
    in_im_q  <= metric_im;
    fmt_in_q <= metric_fmt;
  end

  assign sym_re = round_input(in_re_q);
  assign sym_im = round_input(in_im_q);

  // share the products of one coefficient between the cosine and the sine
  generate
    for (gc = 0; gc < COEFS; gc = gc + 1) begin : g_prod
      assign re_coef[gc] = sym_re * $signed(coef[gc]);
      assign im_coef[gc] = sym_im * $signed(coef[gc]);
    end
  endgenerate

  // rotate the symbol by every test phase
  generate
    for (gt = 0; gt < TESTS; gt = gt + 1) begin : g_test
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

      assign sum_re = {re_coef[gt][PROD_W-1], re_coef[gt]}
          + {im_coef[TESTS-gt][PROD_W-1], im_coef[TESTS-gt]} + ROT_HALF;
      assign sum_im = {im_coef[gt][PROD_W-1], im_coef[gt]}
          - {re_coef[TESTS-gt][PROD_W-1], re_coef[TESTS-gt]} + ROT_HALF;

      always @(posedge clk) begin
        rot_re_q[gt] <= sum_re[ROT_SHIFT+ROT_W-1:ROT_SHIFT];
        rot_im_q[gt] <= sum_im[ROT_SHIFT+ROT_W-1:ROT_SHIFT];
      end

      // squared distance to the nearest point
      assign err_re  = slice_error(rot_re_q[gt], fmt_q);
      assign err_im  = slice_error(rot_im_q[gt], fmt_q);
      assign wide_re = {{(SQ_W - ERR_W) {err_re[ERR_W-1]}}, err_re};
      assign wide_im = {{(SQ_W - ERR_W) {err_im[ERR_W-1]}}, err_im};
      assign sq_re   = wide_re * wide_re;
      assign sq_im   = wide_im * wide_im;

      always @(posedge clk) begin
        dist_q[gt] <= {1'b0, sq_re} + {1'b0, sq_im};
      end

      assign metric_dist[gt*DIST_W+:DIST_W] = dist_q[gt];
    end
  endgenerate

  always @(posedge clk) begin
    fmt_q <= fmt_in_q;
  end

endmodule
