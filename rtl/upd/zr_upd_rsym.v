// Round half away from zero

module zr_upd_rsym (
    value,
    shift,
    result
);

  parameter integer VALUE_W = 16;
  parameter integer SHIFT_W = 4;

  localparam [SHIFT_W-1:0] SHIFT_ONE = {{(SHIFT_W - 1) {1'b0}}, 1'b1};
  localparam [VALUE_W:0] ZERO = {(VALUE_W + 1) {1'b0}};

  // Ports are declared unsigned because the formatter fails on signed
  // non-ANSI port declarations.
  input wire [VALUE_W-1:0] value;
  input wire [SHIFT_W-1:0] shift;
  output wire [VALUE_W-1:0] result;

  wire negative = value[VALUE_W-1];
  wire too_far = {{(32 - SHIFT_W) {1'b0}}, shift} > VALUE_W;
  wire signed [VALUE_W:0] half = {{VALUE_W{1'b0}}, 1'b1} <<< (shift - SHIFT_ONE);
  wire signed [VALUE_W:0] bias;
  wire signed [VALUE_W:0] biased;
  // The top bit is a copy of the sign after any shift.
  // verilator lint_off UNUSEDSIGNAL
  wire signed [VALUE_W:0] shifted;
  // verilator lint_on UNUSEDSIGNAL

  // Subtract one below zero so that ties move away from zero
  wire signed [VALUE_W:0] tie_fix = {{VALUE_W{1'b0}}, negative};

  assign bias = (shift == {SHIFT_W{1'b0}}) ? ZERO : half - tie_fix;
  assign biased = {value[VALUE_W-1], value} + bias;
  assign shifted = biased >>> shift;

  // Anything shifted past the width is below half an LSB
  assign result = too_far ? {VALUE_W{1'b0}} : shifted[VALUE_W-1:0];

endmodule
