// Level sums of the compressor trees of zr_mimo_dot

module zr_mimo_tree_sum #(
    parameter int FILT_PAIR = 0,
    parameter int IMAG = 0
) (
    clk,
    dot_hold,
    dot_taps,
    dot_xi,
    dot_xq,
    dot_yi,
    dot_yq,
    tree_bad
);

  `include "zr_params.vh"
  `include "zr_taps.vh"
  `include "zr_taps_fn.vh"

  // Count vectors left after some levels of 3:2 compressors
  function automatic int tree_size(input int count, input int levels);
    tree_size = count;
    for (int step = 0; step < levels; step++) begin
      if (tree_size > 2) tree_size = (tree_size / 3) * 2 + (tree_size % 3);
    end
  endfunction

  // Shape of the trees, checked against the RTL in lemma 0
  localparam int FIRST_COEF = 2 * FILT_PAIR * ZR_NTAPS;
  localparam int PAIR_COEFS = 2 * ZR_NTAPS;
  localparam int TAPS_W = stored_width(FIRST_COEF, PAIR_COEFS);
  localparam int SLICE_W = ZR_NTAPS * ZR_SMP_W;
  localparam int ACC_W = acc_width(FIRST_COEF);
  localparam int GROUP_COEFS = 6;
  localparam int GROUP_LEVELS = 6;
  localparam int GROUPS = PAIR_COEFS / GROUP_COEFS;
  localparam int GROUP_TERMS = 4 * 2 * GROUP_COEFS;
  localparam int GROUP_OUTS = tree_size(GROUP_TERMS, GROUP_LEVELS);
  localparam int TREE_IN = GROUPS * GROUP_OUTS + 1;
  localparam int TREE_LEVELS = 8;

  // One lemma per group level, one per tree level and one for the adder
  localparam int GROUP_LEMMAS = GROUPS * GROUP_LEVELS;
  localparam int LEMMAS = 1 + GROUP_LEMMAS + TREE_LEVELS + 1;

  input wire clk;
  input wire dot_hold;
  input wire [TAPS_W-1:0] dot_taps;
  input wire [SLICE_W-1:0] dot_xi;
  input wire [SLICE_W-1:0] dot_xq;
  input wire [SLICE_W-1:0] dot_yi;
  input wire [SLICE_W-1:0] dot_yq;
  output wire [LEMMAS-1:0] tree_bad;

  wire [ZR_SMP_W-1:0] dot_z;

  zr_mimo_dot #(
      .FILT_PAIR(FILT_PAIR),
      .IMAG     (IMAG)
  ) u_dot (
      .clk     (clk),
      .dot_hold(dot_hold),
      .dot_taps(dot_taps),
      .dot_xi  (dot_xi),
      .dot_xq  (dot_xq),
      .dot_yi  (dot_yi),
      .dot_yq  (dot_yq),
      .dot_z   (dot_z)
  );

  // Compare the shape with the RTL
  assign tree_bad[0] = (u_dot.ACC_W != ACC_W) || (u_dot.GROUPS != GROUPS)
      || (u_dot.GROUP_OUTS != GROUP_OUTS) || (u_dot.TREE_IN != TREE_IN)
      || (u_dot.LEVELS != TREE_LEVELS) || (u_dot.g_level[TREE_LEVELS].SIZE != 2)
      || (u_dot.g_group[0].u_group.TERMS != GROUP_TERMS)
      || (u_dot.g_group[0].u_group.ACC_W != ACC_W)
      || (u_dot.g_group[0].u_group.OUTS != GROUP_OUTS);

  // Check each group level against the level below
  // A compressor must keep the sum of its three inputs in its sum and carry,
  // modulo 2^ACC_W, and a node passed on must keep its value. Every node of
  // the two levels is in one part, so the levels have the same sum.
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    for (genvar level = 1; level <= GROUP_LEVELS; level++) begin : g_level
      localparam int SIZE = tree_size(GROUP_TERMS, level);
      localparam int PREV_GROUPS = tree_size(GROUP_TERMS, level - 1) / 3;
      localparam int PARTS = SIZE - PREV_GROUPS;

      wire [PARTS-1:0] part_bad;

      for (genvar part = 0; part < PARTS; part++) begin : g_part
        wire [ACC_W-1:0] part_out;
        wire [ACC_W-1:0] part_in;

        if (part < PREV_GROUPS) begin : g_comp
          assign part_out = u_dot.g_group[group].u_group.g_level[level].g_node[2*part].value
              + u_dot.g_group[group].u_group.g_level[level].g_node[2*part+1].value;
          assign part_in = u_dot.g_group[group].u_group.g_level[level-1].g_node[3*part].value
              + u_dot.g_group[group].u_group.g_level[level-1].g_node[3*part+1].value
              + u_dot.g_group[group].u_group.g_level[level-1].g_node[3*part+2].value;
        end else begin : g_pass
          localparam int PASS_OUT = part + PREV_GROUPS;
          localparam int PASS_IN = part + 2 * PREV_GROUPS;

          assign part_out = u_dot.g_group[group].u_group.g_level[level].g_node[PASS_OUT].value;
          assign part_in  = u_dot.g_group[group].u_group.g_level[level-1].g_node[PASS_IN].value;
        end

        assign part_bad[part] = part_out != part_in;
      end

      assign tree_bad[1+group*GROUP_LEVELS+level-1] = (|part_bad)
          || (u_dot.g_group[group].u_group.g_level[level].SIZE != SIZE)
          || (u_dot.g_group[group].u_group.ACC_W != ACC_W)
          || (u_dot.g_group[group].u_group.LEVELS != GROUP_LEVELS);
    end
  end

  // Check each tree level against the level below
  for (genvar level = 1; level <= TREE_LEVELS; level++) begin : g_level
    localparam int SIZE = tree_size(TREE_IN, level);
    localparam int PREV_GROUPS = tree_size(TREE_IN, level - 1) / 3;
    localparam int PARTS = SIZE - PREV_GROUPS;

    wire [PARTS-1:0] part_bad;

    for (genvar part = 0; part < PARTS; part++) begin : g_part
      wire [ACC_W-1:0] part_out;
      wire [ACC_W-1:0] part_in;

      if (part < PREV_GROUPS) begin : g_comp
        assign part_out = u_dot.g_level[level].g_node[2*part].value
            + u_dot.g_level[level].g_node[2*part+1].value;
        assign part_in = u_dot.g_level[level-1].g_node[3*part].value
            + u_dot.g_level[level-1].g_node[3*part+1].value
            + u_dot.g_level[level-1].g_node[3*part+2].value;
      end else begin : g_pass
        assign part_out = u_dot.g_level[level].g_node[part+PREV_GROUPS].value;
        assign part_in  = u_dot.g_level[level-1].g_node[part+2*PREV_GROUPS].value;
      end

      assign part_bad[part] = part_out != part_in;
    end

    assign tree_bad[GROUP_LEMMAS+level] = (|part_bad) || (u_dot.g_level[level].SIZE != SIZE);
  end

  // Check the final adder against the last two nodes
  assign tree_bad[LEMMAS-1] = u_dot.dot_total
      != u_dot.g_level[TREE_LEVELS].g_node[0].value + u_dot.g_level[TREE_LEVELS].g_node[1].value;

endmodule
