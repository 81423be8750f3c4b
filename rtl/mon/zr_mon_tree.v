// Pipelined adder tree

module zr_mon_tree (
    clk,
    terms,
    sum
);

  // Six levels hold up to 64 terms, so the latency is the same at every lane count
  parameter integer COUNT = 8;
  parameter integer IN_W = 24;
  parameter integer LEVELS = 6;
  parameter integer SIGNED = 0;

  localparam integer SLOTS = 1 << LEVELS;
  localparam integer OUT_W = IN_W + LEVELS;

  input wire clk;
  input wire [COUNT*IN_W-1:0] terms;
  output wire [OUT_W-1:0] sum;

  reg [OUT_W-1:0] level_q[0:LEVELS-1][0:SLOTS-1];
  reg [OUT_W-1:0] wide[0:SLOTS-1];
  integer k;

  // Extend the terms and pad the unused slots with zero
  always @* begin : wide_comb
    integer i;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (i < COUNT) begin
        if (SIGNED != 0) begin
          wide[i] = {{LEVELS{terms[i*IN_W+IN_W-1]}}, terms[i*IN_W+:IN_W]};
        end else begin
          wide[i] = {{LEVELS{1'b0}}, terms[i*IN_W+:IN_W]};
        end
      end else begin
        wide[i] = {OUT_W{1'b0}};
      end
    end
  end

  // Add pairs, one level per stage
  always @(posedge clk) begin : level_seq
    integer i;
    for (i = 0; i < SLOTS / 2; i = i + 1) begin
      level_q[0][i] <= wide[2*i] + wide[2*i+1];
    end
    for (k = 1; k < LEVELS; k = k + 1) begin
      for (i = 0; i < (SLOTS >> (k + 1)); i = i + 1) begin
        level_q[k][i] <= level_q[k-1][2*i] + level_q[k-1][2*i+1];
      end
    end
  end

  assign sum = level_q[LEVELS-1][0];

endmodule
