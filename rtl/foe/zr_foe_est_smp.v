// Frequency estimator, fourth power of one sample

module zr_foe_est_smp (
    clk,
    smp_re,
    smp_im,
    smp_fmt,
    smp_quad_re,
    smp_quad_im,
    smp_keep_quad
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer PROD_W = 2 * ZR_SMP_W;
  localparam integer POW_W = 16;
  localparam integer POW_PROD_W = 2 * POW_W;
  localparam signed [POW_PROD_W:0] SQ_HALF = 32;
  localparam signed [POW_PROD_W:0] POW_HALF = 2048;
  localparam integer RING_W = PROD_W + 1;
  localparam signed [RING_W-1:0] RING_INNER_MAX = 98304;
  localparam signed [RING_W-1:0] RING_OUTER_MIN = 229376;

  input wire clk;
  input signed [ZR_SMP_W-1:0] smp_re;
  input signed [ZR_SMP_W-1:0] smp_im;
  input wire smp_fmt;
  output reg signed [POW_W-1:0] smp_quad_re;
  output reg signed [POW_W-1:0] smp_quad_im;
  output reg smp_keep_quad;

  // saturate a rounded power to 16 bits
  function automatic signed [POW_W-1:0] sat_pow;
    input signed [POW_PROD_W:0] value;
    begin
      if (value > 33'sd32767) begin
        sat_pow = 16'sh7fff;
      end else if (value < -33'sd32768) begin
        sat_pow = 16'sh8000;
      end else begin
        sat_pow = value[POW_W-1:0];
      end
    end
  endfunction

  reg signed  [  ZR_SMP_W-1:0] re_q;
  reg signed  [  ZR_SMP_W-1:0] im_q;
  reg                          fmt_in_q;
  reg signed  [    PROD_W-1:0] aa_q;
  reg signed  [    PROD_W-1:0] bb_q;
  reg signed  [    PROD_W-1:0] ab_q;
  reg                          fmt_q;
  wire signed [  POW_PROD_W:0] sq_sum_re;
  wire signed [  POW_PROD_W:0] sq_sum_im;
  reg signed  [     POW_W-1:0] sq_re_q;
  reg signed  [     POW_W-1:0] sq_im_q;
  wire signed [    RING_W-1:0] power;
  wire                         keep;
  reg                          keep_sq_q;
  reg                          keep_pow_q;
  reg signed  [POW_PROD_W-1:0] pp_q;
  reg signed  [POW_PROD_W-1:0] qq_q;
  reg signed  [POW_PROD_W-1:0] pq_q;
  wire signed [  POW_PROD_W:0] quad_sum_re;
  wire signed [  POW_PROD_W:0] quad_sum_im;
  wire signed [     POW_W-1:0] smp_quad_next_re;
  wire signed [     POW_W-1:0] smp_quad_next_im;

  // Register the sample ahead of the multipliers, because the parent
  // passes it straight from its input ports.
  always @(posedge clk) begin
    re_q     <= smp_re;
    im_q     <= smp_im;
    fmt_in_q <= smp_fmt;
  end

  // square the sample
  always @(posedge clk) begin
    aa_q  <= re_q * re_q;
    bb_q  <= im_q * im_q;
    ab_q  <= re_q * im_q;
    fmt_q <= fmt_in_q;
  end

  assign sq_sum_re = $signed(
      {{(POW_PROD_W - PROD_W + 1) {aa_q[PROD_W-1]}}, aa_q}
  ) - $signed(
      {{(POW_PROD_W - PROD_W + 1) {bb_q[PROD_W-1]}}, bb_q}
  ) + SQ_HALF;
  assign sq_sum_im = $signed({{(POW_PROD_W - PROD_W) {ab_q[PROD_W-1]}}, ab_q, 1'b0}) + SQ_HALF;

  always @(posedge clk) begin
    sq_re_q <= sat_pow(sq_sum_re >>> 6);
    sq_im_q <= sat_pow(sq_sum_im >>> 6);
  end

  // Leave the middle ring of 16QAM out of the pairs. Its points sit off the
  // diagonals, so their fourth power carries most of the self-noise.
  assign power = {aa_q[PROD_W-1], aa_q} + {bb_q[PROD_W-1], bb_q};
  assign keep = (fmt_q != ZR_FMT_16QAM[0]) || (power < RING_INNER_MAX) || (power >= RING_OUTER_MIN);

  always @(posedge clk) begin
    keep_sq_q     <= keep;
    keep_pow_q    <= keep_sq_q;
    smp_keep_quad <= keep_pow_q;
  end

  // square again for the fourth power
  always @(posedge clk) begin
    pp_q <= sq_re_q * sq_re_q;
    qq_q <= sq_im_q * sq_im_q;
    pq_q <= sq_re_q * sq_im_q;
  end

  assign quad_sum_re = $signed(
      {pp_q[POW_PROD_W-1], pp_q}
  ) - $signed(
      {qq_q[POW_PROD_W-1], qq_q}
  ) + POW_HALF;
  assign quad_sum_im = $signed({pq_q, 1'b0}) + POW_HALF;

  // round and saturate the fourth power
  assign smp_quad_next_re = sat_pow(quad_sum_re >>> 12);
  assign smp_quad_next_im = sat_pow(quad_sum_im >>> 12);

  always @(posedge clk) begin
    smp_quad_re <= smp_quad_next_re;
    smp_quad_im <= smp_quad_next_im;
  end

endmodule
