// Split 64-bit step counter

module zr_csr_cnt64 (
    clk,
    rst_n,
    load,
    load_value,
    advance,
    value
);

  parameter integer STEP = 4;
  parameter integer DOWN = 0;
  parameter [63:0] RESET_VALUE = 64'd0;

  localparam integer HALF_W = 32;
  localparam [HALF_W-1:0] STEP_HALF = STEP;
  localparam [HALF_W-1:0] WRAP_EDGE = {HALF_W{1'b1}} - STEP_HALF + 1'b1;

  input wire clk;
  input wire rst_n;
  input wire load;
  input wire [2*HALF_W-1:0] load_value;
  input wire advance;
  output wire [2*HALF_W-1:0] value;

  reg  [HALF_W-1:0] low_q;
  reg  [HALF_W-1:0] high_q;
  wire              carry;

  // The high half takes its carry from a compare of the low half with a
  // constant, so no carry chain spans all 64 bits in one cycle.
  assign carry = (DOWN != 0) ? (low_q < STEP_HALF) : (low_q >= WRAP_EDGE);

  // Count or load
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q  <= RESET_VALUE[HALF_W-1:0];
      high_q <= RESET_VALUE[2*HALF_W-1:HALF_W];
    end else if (load) begin
      low_q  <= load_value[HALF_W-1:0];
      high_q <= load_value[2*HALF_W-1:HALF_W];
    end else if (advance) begin
      if (DOWN != 0) begin
        low_q  <= low_q - STEP_HALF;
        high_q <= high_q - {{(HALF_W - 1) {1'b0}}, carry};
      end else begin
        low_q  <= low_q + STEP_HALF;
        high_q <= high_q + {{(HALF_W - 1) {1'b0}}, carry};
      end
    end
  end

  assign value = {high_q, low_q};

endmodule
