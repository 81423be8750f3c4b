// Front-end Gram-Schmidt squares, one sample

module zr_fe_gs_square (
    clk,
    square_i_s9,
    square_q_s9,
    square_ii_s10,
    square_qq_s10,
    square_iq_s10
);

  `include "zr_params.vh"

  localparam integer SQ_W = 2 * ZR_SMP_W;

  input wire clk;
  input wire [ZR_SMP_W-1:0] square_i_s9;
  input wire [ZR_SMP_W-1:0] square_q_s9;
  output reg [SQ_W-1:0] square_ii_s10;
  output reg [SQ_W-1:0] square_qq_s10;
  output reg [SQ_W-1:0] square_iq_s10;

  wire signed [ZR_SMP_W-1:0] yi_s9 = square_i_s9;
  wire signed [ZR_SMP_W-1:0] yq_s9 = square_q_s9;


  // square the orthogonalized sample
  always @(posedge clk) begin
    square_ii_s10 <= yi_s9 * yi_s9;
    square_qq_s10 <= yq_s9 * yq_s9;
    square_iq_s10 <= yi_s9 * yq_s9;
  end

endmodule
