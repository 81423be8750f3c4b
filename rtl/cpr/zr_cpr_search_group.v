// Phase search of one group

module zr_cpr_search_group #(
    parameter integer SCORED   = 2,
    parameter integer WIN_HALF = 8
) (
    clk,
    group_terms,
    group_vld,
    group_phase
);

  localparam integer TESTS = 32;
  localparam integer TEST_W = 5;
  localparam integer DIST_W = 11;
  localparam integer GROUP_SUM_W = DIST_W + $clog2(SCORED);
  localparam integer TERMS = 2 * WIN_HALF + 1;
  localparam integer METRIC_W = GROUP_SUM_W + $clog2(TERMS);
  localparam integer ENTRY_W = TEST_W + METRIC_W;
  localparam integer TERM_W = TESTS * GROUP_SUM_W;
  localparam integer BLOCK_TESTS = 8;
  localparam integer BLOCKS = TESTS / BLOCK_TESTS;
  localparam integer BLOCK_W = BLOCK_TESTS * GROUP_SUM_W;

  input wire clk;
  input wire [TERMS*TERM_W-1:0] group_terms;
  input wire [TERMS-1:0] group_vld;
  output reg [TEST_W-1:0] group_phase;

  wire [TESTS*METRIC_W-1:0] metrics;

  // lowest of four metrics with their phases, the lower phase on a tie
  function automatic [ENTRY_W-1:0] pick_four;
    input [4*ENTRY_W-1:0] entries;
    reg [METRIC_W-1:0] value[0:3];
    reg [3:0] lose;
    reg lower;
    integer i;
    integer j;
    begin
      for (i = 0; i < 4; i = i + 1) begin
        value[i] = entries[i*ENTRY_W+:METRIC_W];
      end
      lose = 4'b0000;
      for (i = 0; i < 4; i = i + 1) begin
        for (j = i + 1; j < 4; j = j + 1) begin
          lower   = value[j] < value[i];
          lose[i] = lose[i] | lower;
          lose[j] = lose[j] | !lower;
        end
      end
      pick_four = {ENTRY_W{1'b0}};
      for (i = 0; i < 4; i = i + 1) begin
        pick_four = pick_four | ({ENTRY_W{!lose[i]}} & entries[i*ENTRY_W+:ENTRY_W]);
      end
    end
  endfunction

  // Pick the lowest metric of the 32 test phases, the lowest phase on a tie.
  // Four-way rounds need three levels of compares instead of five.
  function automatic [TEST_W-1:0] best_phase;
    input [TESTS*METRIC_W-1:0] values;
    reg [TESTS*ENTRY_W-1:0] first;
    reg [TESTS/4*ENTRY_W-1:0] second;
    reg [TESTS/16*ENTRY_W-1:0] third;
    integer node;
    begin
      for (node = 0; node < TESTS; node = node + 1) begin
        first[node*ENTRY_W+:ENTRY_W] = {node[TEST_W-1:0], values[node*METRIC_W+:METRIC_W]};
      end
      for (node = 0; node < TESTS / 4; node = node + 1) begin
        second[node*ENTRY_W+:ENTRY_W] = pick_four(first[node*4*ENTRY_W+:4*ENTRY_W]);
      end
      for (node = 0; node < TESTS / 16; node = node + 1) begin
        third[node*ENTRY_W+:ENTRY_W] = pick_four(second[node*4*ENTRY_W+:4*ENTRY_W]);
      end
      if (third[ENTRY_W+:METRIC_W] < third[0+:METRIC_W]) begin
        best_phase = third[ENTRY_W+METRIC_W+:TEST_W];
      end else begin
        best_phase = third[METRIC_W+:TEST_W];
      end
    end
  endfunction

  // Add the window of each block of test phases
  genvar gb;
  genvar gw;
  generate
    for (gb = 0; gb < BLOCKS; gb = gb + 1) begin : g_block
      wire [TERMS*BLOCK_W-1:0] block_terms;

      for (gw = 0; gw < TERMS; gw = gw + 1) begin : g_term
        assign block_terms[gw*BLOCK_W+:BLOCK_W] = group_terms[gw*TERM_W+gb*BLOCK_W+:BLOCK_W];
      end

      zr_cpr_search_sum #(
          .SCORED  (SCORED),
          .WIN_HALF(WIN_HALF),
          .TESTS   (BLOCK_TESTS)
      ) u_sum (
          .clk       (clk),
          .sum_terms (block_terms),
          .sum_vld   (group_vld),
          .sum_metric(metrics[gb*BLOCK_TESTS*METRIC_W+:BLOCK_TESTS*METRIC_W])
      );
    end
  endgenerate

  // pick the phase of the group
  always @(posedge clk) begin
    group_phase <= best_phase(metrics);
  end

endmodule
