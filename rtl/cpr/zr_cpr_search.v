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
  localparam integer TERM_W = TESTS * GROUP_SUM_W;
  localparam integer BEATS = 2 * AHEAD + 1;
  localparam integer MSYMS = GROUPS * SCORED;
  localparam integer BEAT_W = GROUPS * TERM_W;
  localparam integer LINE_W = BEATS * BEAT_W;

  input wire clk;
  input wire rst_n;
  input wire [MSYMS*TESTS*DIST_W-1:0] search_dist;
  input wire search_vld;
  output wire [GROUPS*TEST_W-1:0] search_phase;

  reg [GROUP_SUM_W-1:0] group_sum[0:GROUPS*TESTS-1];
  // The window of the first group ends before the oldest beat, so at some
  // lane counts the top bits of the line are unused.
  // verilator lint_off UNUSEDSIGNAL
  reg [LINE_W-1:0] line_q;
  // verilator lint_on UNUSEDSIGNAL
  wire [BEAT_W-1:0] beat_sums;
  integer n;
  integer t;
  integer m;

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

  // Gather the window of each group of the middle beat, the terms in the
  // order of their groups
  genvar gn;
  genvar gw;
  generate
    for (gn = 0; gn < GROUPS; gn = gn + 1) begin : g_group
      wire [TERMS*TERM_W-1:0] group_terms;
      wire [TERMS-1:0] group_vld;
      // The window of a group covers only some of the beats.
      // verilator lint_off UNUSEDSIGNAL
      reg [BEATS-1:0] line_vld_q;
      // verilator lint_on UNUSEDSIGNAL

      // Give every group its own valid line, and keep synthesis from merging
      // the copies. A shared line would drive the valid inputs of all groups
      // of a beat from one net, 339 pins at 52 lanes, which synthesis leaves
      // unbuffered.
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          line_vld_q <= {BEATS{1'b0}};
        end else begin
          line_vld_q <= {line_vld_q[BEATS-2:0], search_vld};
        end
      end

      for (gw = 0; gw < TERMS; gw = gw + 1) begin : g_term
        localparam integer OFFSET = gn + gw - WIN_HALF + AHEAD * GROUPS;
        localparam integer BEAT = 2 * AHEAD - OFFSET / GROUPS;

        assign group_terms[gw*TERM_W+:TERM_W] = line_q[BEAT*BEAT_W+(OFFSET%GROUPS)*TERM_W+:TERM_W];
        assign group_vld[gw] = line_vld_q[BEAT];
      end

      zr_cpr_search_group #(
          .SCORED  (SCORED),
          .WIN_HALF(WIN_HALF)
      ) u_group (
          .clk        (clk),
          .group_terms(group_terms),
          .group_vld  (group_vld),
          .group_phase(search_phase[gn*TEST_W+:TEST_W])
      );
    end
  endgenerate

endmodule
