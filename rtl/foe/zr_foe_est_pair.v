// Frequency estimator, phase step of one symbol pair

module zr_foe_est_pair (
    clk,
    pair_far_re,
    pair_far_im,
    pair_keep_far,
    pair_first_re,
    pair_first_im,
    pair_keep_first,
    pair_term_re,
    pair_term_im
);

  localparam integer POW_W = 16;
  localparam integer POW_PROD_W = 2 * POW_W;
  localparam integer TERM_W = 20;
  localparam signed [POW_PROD_W:0] TERM_HALF = 512;

  input wire clk;
  input signed [POW_W-1:0] pair_far_re;
  input signed [POW_W-1:0] pair_far_im;
  input wire pair_keep_far;
  input signed [POW_W-1:0] pair_first_re;
  input signed [POW_W-1:0] pair_first_im;
  input wire pair_keep_first;
  output reg signed [TERM_W-1:0] pair_term_re;
  output reg signed [TERM_W-1:0] pair_term_im;

  // saturate a rounded pair term to 20 bits
  function automatic signed [TERM_W-1:0] sat_term;
    input signed [POW_PROD_W:0] value;
    begin
      if (value > 33'sd524287) begin
        sat_term = 20'sh7ffff;
      end else if (value < -33'sd524288) begin
        sat_term = 20'sh80000;
      end else begin
        sat_term = value[TERM_W-1:0];
      end
    end
  endfunction

  reg signed  [POW_PROD_W-1:0] ac_q;
  reg signed  [POW_PROD_W-1:0] bd_q;
  reg signed  [POW_PROD_W-1:0] bc_q;
  reg signed  [POW_PROD_W-1:0] ad_q;
  reg                          keep_q;
  wire signed [  POW_PROD_W:0] sum_re;
  wire signed [  POW_PROD_W:0] sum_im;

  // multiply the second symbol by the conjugate of the first
  always @(posedge clk) begin
    ac_q   <= pair_far_re * pair_first_re;
    bd_q   <= pair_far_im * pair_first_im;
    bc_q   <= pair_far_im * pair_first_re;
    ad_q   <= pair_far_re * pair_first_im;
    keep_q <= pair_keep_far && pair_keep_first;
  end

  // round, saturate and drop the pairs on the middle ring
  assign sum_re = $signed(
      {ac_q[POW_PROD_W-1], ac_q}
  ) + $signed(
      {bd_q[POW_PROD_W-1], bd_q}
  ) + TERM_HALF;
  assign sum_im = $signed(
      {bc_q[POW_PROD_W-1], bc_q}
  ) - $signed(
      {ad_q[POW_PROD_W-1], ad_q}
  ) + TERM_HALF;

  always @(posedge clk) begin
    if (keep_q) begin
      pair_term_re <= sat_term(sum_re >>> 10);
      pair_term_im <= sat_term(sum_im >>> 10);
    end else begin
      pair_term_re <= {TERM_W{1'b0}};
      pair_term_im <= {TERM_W{1'b0}};
    end
  end

endmodule
