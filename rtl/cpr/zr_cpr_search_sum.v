// Window sums of a block of test phases

module zr_cpr_search_sum #(
    parameter integer SCORED   = 2,
    parameter integer WIN_HALF = 8,
    parameter integer TESTS    = 8
) (
    clk,
    sum_terms,
    sum_vld,
    sum_metric
);

  localparam integer DIST_W = 11;
  localparam integer GROUP_SUM_W = DIST_W + $clog2(SCORED);
  localparam integer TERMS = 2 * WIN_HALF + 1;
  localparam integer METRIC_W = GROUP_SUM_W + $clog2(TERMS);
  localparam integer PARTS = 4;
  localparam integer PART_TERMS = (TERMS + PARTS - 1) / PARTS;
  localparam integer LEAVES = PART_TERMS > PARTS ? PART_TERMS : PARTS;
  localparam integer TERM_W = TESTS * GROUP_SUM_W;

  input wire clk;
  input wire [TERMS*TERM_W-1:0] sum_terms;
  input wire [TERMS-1:0] sum_vld;
  output wire [TESTS*METRIC_W-1:0] sum_metric;

  reg [METRIC_W-1:0] part_q[0:TESTS*PARTS-1];
  reg [METRIC_W-1:0] metric_q[0:TESTS-1];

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

  // Split the window into PARTS runs of neighbouring groups, each added as a
  // tree, and add the run sums a cycle later, because half a window of 13
  // terms does not fit one cycle. A term of a beat without data is zero.
  genvar gt;
  genvar gp;
  genvar gl;
  generate
    for (gt = 0; gt < TESTS; gt = gt + 1) begin : g_test
      wire [LEAVES*METRIC_W-1:0] metric_terms;

      for (gp = 0; gp < PARTS; gp = gp + 1) begin : g_part
        wire [LEAVES*METRIC_W-1:0] part_terms;

        for (gl = 0; gl < LEAVES; gl = gl + 1) begin : g_leaf
          localparam integer TERM = gp * PART_TERMS + gl;

          if (gl < PART_TERMS && TERM < TERMS) begin : g_term
            assign part_terms[gl*METRIC_W+:METRIC_W] = sum_vld[TERM] ? {
              {(METRIC_W - GROUP_SUM_W) {1'b0}},
              sum_terms[TERM*TERM_W+gt*GROUP_SUM_W+:GROUP_SUM_W]
            } : {METRIC_W{1'b0}};
          end else begin : g_pad
            assign part_terms[gl*METRIC_W+:METRIC_W] = {METRIC_W{1'b0}};
          end
        end

        always @(posedge clk) begin
          part_q[gt*PARTS+gp] <= tree_sum(part_terms);
        end

        assign metric_terms[gp*METRIC_W+:METRIC_W] = part_q[gt*PARTS+gp];
      end

      if (LEAVES > PARTS) begin : g_fill
        localparam integer FILL_W = (LEAVES - PARTS) * METRIC_W;

        assign metric_terms[LEAVES*METRIC_W-1:PARTS*METRIC_W] = {FILL_W{1'b0}};
      end

      // add the run sums of each test phase
      always @(posedge clk) begin
        metric_q[gt] <= tree_sum(metric_terms);
      end

      assign sum_metric[gt*METRIC_W+:METRIC_W] = metric_q[gt];
    end
  endgenerate

endmodule
