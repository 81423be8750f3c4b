// Blind phase search window and decision

module zr_cpr_search #(
    parameter integer GROUPS = 1,
    parameter integer SCORED = 2,
    parameter integer AHEAD = 8,
    parameter integer WIN_HALF = 8
) (
    clk,
    rst_n,
    search_dist,
    search_vld,
    search_phase
);

  localparam integer TESTS = 32;
  localparam integer TEST_W = 5;
  localparam integer DIST_W = 11;
  localparam integer GROUP_SUM_W = DIST_W + $clog2(SCORED);
  localparam integer TERMS = 2 * WIN_HALF + 1;
  localparam integer METRIC_W = GROUP_SUM_W + $clog2(TERMS);
  localparam integer PARTS = 4;
  localparam integer PART_TERMS = (TERMS + PARTS - 1) / PARTS;
  localparam integer LEAVES = PART_TERMS > PARTS ? PART_TERMS : PARTS;
  localparam integer ENTRY_W = TEST_W + METRIC_W;
  localparam integer BEATS = 2 * AHEAD + 1;
  localparam integer MSYMS = GROUPS * SCORED;
  localparam integer BEAT_W = GROUPS * TESTS * GROUP_SUM_W;
  localparam integer LINE_W = BEATS * BEAT_W;

  input wire clk;
  input wire rst_n;
  input wire [MSYMS*TESTS*DIST_W-1:0] search_dist;
  input wire search_vld;
  output wire [GROUPS*TEST_W-1:0] search_phase;

  reg [GROUP_SUM_W-1:0] group_sum[0:GROUPS*TESTS-1];
  reg [LINE_W-1:0] line_q;
  wire [BEAT_W-1:0] beat_sums;
  reg [BEATS-1:0] line_vld_q;
  reg [LEAVES*METRIC_W-1:0] part_terms[0:GROUPS*TESTS*PARTS-1];
  reg [METRIC_W-1:0] part_q[0:GROUPS*TESTS*PARTS-1];
  reg [LEAVES*METRIC_W-1:0] metric_terms[0:GROUPS*TESTS-1];
  reg [METRIC_W-1:0] metric_q[0:GROUPS*TESTS-1];
  reg [TEST_W-1:0] phase_q[0:GROUPS-1];
  integer n;
  integer t;
  integer m;
  integer w;
  integer p;
  integer k;
  /* verilator lint_off UNUSEDSIGNAL */
  integer offset;
  integer beat;
  integer part;
  integer slot;
  /* verilator lint_on UNUSEDSIGNAL */

  // add LEAVES values as a balanced tree
  function automatic [METRIC_W-1:0] tree_sum;
    input [LEAVES*METRIC_W-1:0] terms;
    reg [METRIC_W-1:0] node[0:2*LEAVES-2];
    integer leaf;
    begin
      for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin
        node[LEAVES-1+leaf] = terms[leaf*METRIC_W+:METRIC_W];
      end
      for (leaf = LEAVES - 2; leaf >= 0; leaf = leaf - 1) begin
        node[leaf] = node[2*leaf+1] + node[2*leaf+2];
      end
      tree_sum = node[0];
    end
  endfunction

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
    input [TESTS*METRIC_W-1:0] metrics;
    reg [TESTS*ENTRY_W-1:0] first;
    reg [TESTS/4*ENTRY_W-1:0] second;
    reg [TESTS/16*ENTRY_W-1:0] third;
    integer node;
    begin
      for (node = 0; node < TESTS; node = node + 1) begin
        first[node*ENTRY_W+:ENTRY_W] = {node[TEST_W-1:0], metrics[node*METRIC_W+:METRIC_W]};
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

  // sum the scored symbols of each group of the newest beat
  always @(*) begin
    for (n = 0; n < GROUPS; n = n + 1) begin
      for (t = 0; t < TESTS; t = t + 1) begin
        group_sum[n*TESTS+t] = {GROUP_SUM_W{1'b0}};
        for (m = n * SCORED; m < (n + 1) * SCORED; m = m + 1) begin
          group_sum[n*TESTS+t] = group_sum[n*TESTS+t]
              + {{(GROUP_SUM_W - DIST_W) {1'b0}}, search_dist[(m*TESTS+t)*DIST_W+:DIST_W]};
        end
      end
    end
  end

  // keep the groups of the last 2 AHEAD + 1 beats, the newest in the low bits
  generate
    genvar gs;
    for (gs = 0; gs < GROUPS * TESTS; gs = gs + 1) begin : g_sum
      assign beat_sums[gs*GROUP_SUM_W+:GROUP_SUM_W] = group_sum[gs];
    end
  endgenerate

  always @(posedge clk) begin
    line_q <= {line_q[LINE_W-BEAT_W-1:0], beat_sums};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_vld_q <= {BEATS{1'b0}};
    end else begin
      line_vld_q <= {line_vld_q[BEATS-2:0], search_vld};
    end
  end

  // Split the window of each group of the middle beat into PARTS runs of
  // neighbouring groups, skipping beats without data. Each run is added as a
  // tree and the run sums a cycle later, because half a window of 13 terms
  // does not fit one cycle.
  always @(*) begin
    for (n = 0; n < GROUPS; n = n + 1) begin
      for (t = 0; t < TESTS; t = t + 1) begin
        for (p = 0; p < PARTS; p = p + 1) begin
          part_terms[(n*TESTS+t)*PARTS+p] = {(LEAVES * METRIC_W) {1'b0}};
        end
        for (w = -WIN_HALF; w <= WIN_HALF; w = w + 1) begin
          offset = n + w + AHEAD * GROUPS;
          beat   = 2 * AHEAD - offset / GROUPS;
          part   = (w + WIN_HALF) / PART_TERMS;
          slot   = (w + WIN_HALF) % PART_TERMS;
          if (line_vld_q[beat]) begin
            part_terms[(n*TESTS+t)*PARTS+part][slot*METRIC_W+:METRIC_W] = {
              {(METRIC_W - GROUP_SUM_W) {1'b0}},
              line_q[beat*BEAT_W+((offset%GROUPS)*TESTS+t)*GROUP_SUM_W+:GROUP_SUM_W]
            };
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < GROUPS * TESTS * PARTS; k = k + 1) begin
      part_q[k] <= tree_sum(part_terms[k]);
    end
  end

  // add the run sums of each group and test phase
  always @(*) begin
    for (k = 0; k < GROUPS * TESTS; k = k + 1) begin
      metric_terms[k] = {(LEAVES * METRIC_W) {1'b0}};
      for (p = 0; p < PARTS; p = p + 1) begin
        metric_terms[k][p*METRIC_W+:METRIC_W] = part_q[k*PARTS+p];
      end
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < GROUPS * TESTS; k = k + 1) begin
      metric_q[k] <= tree_sum(metric_terms[k]);
    end
  end

  // pick the phase of each group
  generate
    genvar gn;
    genvar gt;
    for (gn = 0; gn < GROUPS; gn = gn + 1) begin : g_out
      wire [TESTS*METRIC_W-1:0] group_metrics;
      for (gt = 0; gt < TESTS; gt = gt + 1) begin : g_test
        assign group_metrics[gt*METRIC_W+:METRIC_W] = metric_q[gn*TESTS+gt];
      end

      always @(posedge clk) begin
        phase_q[gn] <= best_phase(group_metrics);
      end

      assign search_phase[gn*TEST_W+:TEST_W] = phase_q[gn];
    end
  endgenerate

endmodule
