// Blind phase search window and decision

module zr_cpr_search #(
    parameter integer SUB_MSYMS = 7,
    parameter integer WIN_HALF  = 2
) (
    clk,
    rst_n,
    search_dist,
    search_vld,
    search_phase
);

  localparam integer SUBS = 4;
  localparam integer TESTS = 32;
  localparam integer TEST_W = 5;
  localparam integer DIST_W = 11;
  localparam integer SUBSUM_W = 15;
  localparam integer METRIC_W = 18;
  localparam integer GROUP = 8;
  localparam integer GROUPS = TESTS / GROUP;
  localparam integer GROUP_W = 3;
  localparam integer MSYMS = SUBS * SUB_MSYMS;

  input wire clk;
  input wire rst_n;
  input wire [MSYMS*TESTS*DIST_W-1:0] search_dist;
  input wire search_vld;
  output wire [SUBS*TEST_W-1:0] search_phase;

  reg [SUBSUM_W-1:0] cur_q[0:SUBS*TESTS-1];
  reg [SUBSUM_W-1:0] prev_q[0:SUBS*TESTS-1];
  reg cur_vld_q;
  reg prev_vld_q;
  reg [SUBSUM_W-1:0] next_sum[0:SUBS*TESTS-1];
  reg [METRIC_W-1:0] metric[0:SUBS*TESTS-1];
  reg [METRIC_W-1:0] metric_q[0:SUBS*TESTS-1];
  reg [METRIC_W-1:0] best_a[0:SUBS*GROUPS-1];
  reg [GROUP_W-1:0] index_a[0:SUBS*GROUPS-1];
  reg [METRIC_W-1:0] best_a_q[0:SUBS*GROUPS-1];
  reg [GROUP_W-1:0] index_a_q[0:SUBS*GROUPS-1];
  reg [TEST_W-1:0] phase_b[0:SUBS-1];
  reg [TEST_W-1:0] phase_q[0:SUBS-1];
  reg group_wins;
  reg beat_wins;
  integer n;
  integer t;
  integer m;
  integer w;
  integer g;
  integer i;
  integer k;
  integer index;

  // sum each sub-block of the newest beat
  always @(*) begin
    for (n = 0; n < SUBS; n = n + 1) begin
      for (t = 0; t < TESTS; t = t + 1) begin
        next_sum[n*TESTS+t] = {SUBSUM_W{1'b0}};
        for (m = n * SUB_MSYMS; m < (n + 1) * SUB_MSYMS; m = m + 1) begin
          next_sum[n*TESTS+t] = next_sum[n*TESTS+t]
              + {{(SUBSUM_W - DIST_W) {1'b0}}, search_dist[(m*TESTS+t)*DIST_W+:DIST_W]};
        end
      end
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < SUBS * TESTS; k = k + 1) begin
      cur_q[k]  <= next_sum[k];
      prev_q[k] <= cur_q[k];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_vld_q  <= 1'b0;
      prev_vld_q <= 1'b0;
    end else begin
      cur_vld_q  <= search_vld;
      prev_vld_q <= cur_vld_q;
    end
  end

  // add the window around each sub-block of the middle beat
  always @(*) begin
    for (n = 0; n < SUBS; n = n + 1) begin
      for (t = 0; t < TESTS; t = t + 1) begin
        metric[n*TESTS+t] = {METRIC_W{1'b0}};
        for (w = -WIN_HALF; w <= WIN_HALF; w = w + 1) begin
          index = n + w;
          if (index < 0) begin
            if (prev_vld_q) begin
              metric[n*TESTS+t] = metric[n*TESTS+t]
                  + {{(METRIC_W - SUBSUM_W) {1'b0}}, prev_q[(index+SUBS)*TESTS+t]};
            end
          end else if (index < SUBS) begin
            if (cur_vld_q) begin
              metric[n*TESTS+t] = metric[n*TESTS+t]
                  + {{(METRIC_W - SUBSUM_W) {1'b0}}, cur_q[index*TESTS+t]};
            end
          end else if (search_vld) begin
            metric[n*TESTS+t] = metric[n*TESTS+t]
                + {{(METRIC_W - SUBSUM_W) {1'b0}}, next_sum[(index-SUBS)*TESTS+t]};
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < SUBS * TESTS; k = k + 1) begin
      metric_q[k] <= metric[k];
    end
  end

  // pick the lowest metric in each group of eight, lowest index on a tie
  always @(*) begin
    for (n = 0; n < SUBS; n = n + 1) begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        best_a[n*GROUPS+g]  = metric_q[n*TESTS+g*GROUP];
        index_a[n*GROUPS+g] = {GROUP_W{1'b0}};
        for (i = 0; i < GROUP; i = i + 1) begin
          group_wins = 1'b1;
          for (k = 0; k < GROUP; k = k + 1) begin
            if (k < i && metric_q[n*TESTS+g*GROUP+k] <= metric_q[n*TESTS+g*GROUP+i]) begin
              group_wins = 1'b0;
            end
            if (k > i && metric_q[n*TESTS+g*GROUP+k] < metric_q[n*TESTS+g*GROUP+i]) begin
              group_wins = 1'b0;
            end
          end
          if (group_wins) begin
            best_a[n*GROUPS+g]  = metric_q[n*TESTS+g*GROUP+i];
            index_a[n*GROUPS+g] = i[GROUP_W-1:0];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < SUBS * GROUPS; k = k + 1) begin
      best_a_q[k]  <= best_a[k];
      index_a_q[k] <= index_a[k];
    end
  end

  // pick the best group the same way
  always @(*) begin
    for (n = 0; n < SUBS; n = n + 1) begin
      phase_b[n] = {TEST_W{1'b0}};
      for (g = 0; g < GROUPS; g = g + 1) begin
        beat_wins = 1'b1;
        for (k = 0; k < GROUPS; k = k + 1) begin
          if (k < g && best_a_q[n*GROUPS+k] <= best_a_q[n*GROUPS+g]) begin
            beat_wins = 1'b0;
          end
          if (k > g && best_a_q[n*GROUPS+k] < best_a_q[n*GROUPS+g]) begin
            beat_wins = 1'b0;
          end
        end
        if (beat_wins) begin
          phase_b[n] = {g[TEST_W-GROUP_W-1:0], index_a_q[n*GROUPS+g]};
        end
      end
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < SUBS; n = n + 1) begin
      phase_q[n] <= phase_b[n];
    end
  end

  generate
    genvar gn;
    for (gn = 0; gn < SUBS; gn = gn + 1) begin : g_out
      assign search_phase[gn*TEST_W+:TEST_W] = phase_q[gn];
    end
  endgenerate

endmodule
