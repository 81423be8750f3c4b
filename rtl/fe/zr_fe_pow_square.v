// Front-end power estimate, square of one sample

module zr_fe_pow_square (
    clk,
    square_smp_s2,
    square_sq_s3
);

  `include "zr_params.vh"

  localparam integer SQ_W = 2 * ZR_SMP_W - 1;

  input wire clk;
  input wire [ZR_SMP_W-1:0] square_smp_s2;
  output reg [SQ_W-1:0] square_sq_s3;

  wire signed [ZR_SMP_W-1:0] smp = square_smp_s2;


  // square the sample
  always @(posedge clk) begin
    square_sq_s3 <= smp * smp;
  end

endmodule
