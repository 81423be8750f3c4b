// Serial reciprocal of the reinit divisor

module zr_upd_recip (
    clk,
    start,
    run,
    divisor,
    quotient
);

  parameter integer DIV_W = 16;
  parameter integer QUO_W = DIV_W - 1;

  localparam integer REM_W = DIV_W + 1;
  localparam [DIV_W-1:0] HEAD = {2'b00, {(DIV_W - 2) {1'b1}}};

  input wire clk;
  input wire start;
  input wire run;
  input wire [DIV_W-1:0] divisor;
  output reg [QUO_W-1:0] quotient;

  reg [DIV_W-1:0] remainder;

  // Start below the divisor and bring in one dividend bit, always one
  wire [DIV_W-1:0] rem_now = start ? HEAD : remainder;
  wire [REM_W-1:0] trial = {rem_now, 1'b1};
  wire [DIV_W-1:0] diff = trial[DIV_W-1:0] - divisor;
  wire take = trial >= {1'b0, divisor};

  // Restoring step, one quotient bit per cycle
  always @(posedge clk) begin
    if (run) begin
      remainder <= take ? diff[DIV_W-1:0] : trial[DIV_W-1:0];
      quotient  <= {quotient[QUO_W-2:0], take};
    end
  end

endmodule
