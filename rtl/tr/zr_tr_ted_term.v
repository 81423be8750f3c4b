// Gardner timing-error detector, one term

module zr_tr_ted_term (
    clk,
    term_prev_s4,
    term_mid_s4,
    term_next_s4,
    term_prod_s6
);

  `include "zr_params.vh"

  localparam integer DIFF_W = ZR_SMP_W + 1;
  localparam integer PROD_W = ZR_SMP_W + DIFF_W;

  input wire clk;
  input wire [ZR_SMP_W-1:0] term_prev_s4;
  input wire [ZR_SMP_W-1:0] term_mid_s4;
  input wire [ZR_SMP_W-1:0] term_next_s4;
  output reg [PROD_W-1:0] term_prod_s6;

  reg signed [ZR_SMP_W-1:0] mid_s5;
  reg signed [  DIFF_W-1:0] diff_s5;

  reg signed [  DIFF_W-1:0] prev_wide;
  reg signed [  DIFF_W-1:0] next_wide;
  reg signed [  PROD_W-1:0] prod_next;


  // midpoint and symbol difference
  always @* begin
    prev_wide = {term_prev_s4[ZR_SMP_W-1], term_prev_s4};
    next_wide = {term_next_s4[ZR_SMP_W-1], term_next_s4};
  end

  always @(posedge clk) begin
    mid_s5  <= term_mid_s4;
    diff_s5 <= prev_wide - next_wide;
  end

  // product
  always @* begin
    prod_next = mid_s5 * diff_s5;
  end

  always @(posedge clk) begin
    term_prod_s6 <= prod_next;
  end

endmodule
