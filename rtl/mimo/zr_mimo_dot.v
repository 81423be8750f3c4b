// Equalizer output component

module zr_mimo_dot #(
    parameter integer FILT_PAIR = 0,
    parameter integer IMAG = 0
) (
    clk,
    dot_hold,
    dot_taps,
    dot_xi,
    dot_xq,
    dot_yi,
    dot_yq,
    dot_z
);

  `include "zr_params.vh"
  `include "zr_taps.vh"
  `include "zr_taps_fn.vh"

  localparam integer PAIR_COEFS = 2 * ZR_NTAPS;
  localparam integer FIRST_COEF = 2 * FILT_PAIR * ZR_NTAPS;
  localparam integer PRODS = 2 * PAIR_COEFS;
  localparam integer PIECE_W = 3;
  localparam integer PIECES = ZR_SMP_W / PIECE_W;
  localparam integer SLICE_W = ZR_NTAPS * ZR_SMP_W;
  localparam integer RND_SHIFT = ZR_TAP_FRAC;
  // A group must divide the pair. Six compressor levels in the groups and
  // eight here balance the two stages.
  localparam integer GROUP_COEFS = 6;
  localparam integer GROUP_LEVELS = 6;
  localparam integer GROUPS = PAIR_COEFS / GROUP_COEFS;

  // Tell whether a term is subtracted
  function automatic integer term_negated;
    input integer prod;
    begin
      term_negated = 0;
      if (IMAG == 0 && prod % 2 == 1) term_negated = 1;
    end
  endfunction

  // Sum the constants of every term and the rounding half
  function automatic [63:0] term_constant;
    input integer count;
    integer prod;
    integer piece;
    integer width;
    integer pos;
    begin
      term_constant = 64'd1 << (RND_SHIFT - 1);
      for (prod = 0; prod < count; prod = prod + 1) begin
        width = tap_width(FIRST_COEF + prod / 2) + PIECE_W;
        for (piece = 0; piece < PIECES; piece = piece + 1) begin
          pos = piece * PIECE_W + ZR_TAP_FRAC - tap_bw(FIRST_COEF + prod / 2);
          if (term_negated(prod) != 0) term_constant = term_constant + (64'd1 << pos);
          term_constant = term_constant - (64'd1 << (pos + width - 1));
        end
      end
    end
  endfunction

  // Count vectors left after some levels of 3:2 compressors
  function automatic integer tree_size;
    input integer count;
    input integer levels;
    integer step;
    begin
      tree_size = count;
      for (step = 0; step < levels; step = step + 1) begin
        if (tree_size > 2) tree_size = (tree_size / 3) * 2 + (tree_size % 3);
      end
    end
  endfunction

  // Count levels until two vectors are left
  function automatic integer tree_levels;
    input integer count;
    integer step;
    integer size;
    begin
      tree_levels = 0;
      size = count;
      for (step = 0; step < 32; step = step + 1) begin
        if (size > 2) begin
          size = (size / 3) * 2 + (size % 3);
          tree_levels = step + 1;
        end
      end
    end
  endfunction

  localparam integer TAPS_W = stored_width(FIRST_COEF, PAIR_COEFS);
  localparam integer ACC_W = acc_width(FIRST_COEF);
  localparam integer QUOT_W = ACC_W - RND_SHIFT;
  localparam [63:0] CONST_FULL = term_constant(PRODS);
  localparam [ACC_W-1:0] CONST_TERM = CONST_FULL[ACC_W-1:0];
  localparam integer GROUP_OUTS = tree_size(PIECES * 2 * GROUP_COEFS, GROUP_LEVELS);
  localparam integer TREE_IN = GROUPS * GROUP_OUTS + 1;
  localparam integer LEVELS = tree_levels(TREE_IN);

  input wire clk;
  input wire dot_hold;
  input wire [TAPS_W-1:0] dot_taps;
  input wire [SLICE_W-1:0] dot_xi;
  input wire [SLICE_W-1:0] dot_xq;
  input wire [SLICE_W-1:0] dot_yi;
  input wire [SLICE_W-1:0] dot_yq;
  output reg [ZR_SMP_W-1:0] dot_z;

  // verilator lint_off UNUSEDSIGNAL
  wire [ACC_W-1:0] dot_total;
  // verilator lint_on UNUSEDSIGNAL
  wire [QUOT_W-1:0] dot_quot;
  wire dot_ovf;
  reg [TAPS_W-1:0] dot_taps_q;
  reg [SLICE_W-1:0] dot_xi_q;
  reg [SLICE_W-1:0] dot_xq_q;
  reg [SLICE_W-1:0] dot_yi_q;
  reg [SLICE_W-1:0] dot_yq_q;
  wire [PRODS*ZR_SMP_W-1:0] dot_smp;
  wire [GROUPS*GROUP_OUTS*ACC_W-1:0] dot_csa;

  genvar k;
  genvar group;
  genvar level;
  genvar node;

  // Lane distribution register
  always @(posedge clk) begin
    if (!dot_hold) begin
      dot_taps_q <= dot_taps;
    end
  end

  // Register the lane window
  always @(posedge clk) begin
    dot_xi_q <= dot_xi;
    dot_xq_q <= dot_xq;
    dot_yi_q <= dot_yi;
    dot_yq_q <= dot_yq;
  end

  // Select the sample of each product
  generate
    for (k = 0; k < PRODS; k = k + 1) begin : g_smp
      localparam integer ELEM = ZR_NTAPS - 1 - ((k / 2) % ZR_NTAPS);
      localparam integer POL_Y = (k / 2) / ZR_NTAPS;
      localparam integer USE_Q = (k % 2) ^ IMAG;

      if (POL_Y == 0 && USE_Q == 0) begin : g_xi
        assign dot_smp[k*ZR_SMP_W+:ZR_SMP_W] = dot_xi_q[ELEM*ZR_SMP_W+:ZR_SMP_W];
      end else if (POL_Y == 0) begin : g_xq
        assign dot_smp[k*ZR_SMP_W+:ZR_SMP_W] = dot_xq_q[ELEM*ZR_SMP_W+:ZR_SMP_W];
      end else if (USE_Q == 0) begin : g_yi
        assign dot_smp[k*ZR_SMP_W+:ZR_SMP_W] = dot_yi_q[ELEM*ZR_SMP_W+:ZR_SMP_W];
      end else begin : g_yq
        assign dot_smp[k*ZR_SMP_W+:ZR_SMP_W] = dot_yq_q[ELEM*ZR_SMP_W+:ZR_SMP_W];
      end
    end
  endgenerate

  // Multiply and compress in groups of taps
  // The groups leave the ones of their inverted pieces and the weights of
  // their flipped sign bits to CONST_TERM.
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam integer FIRST = group * GROUP_COEFS;
      localparam integer POS = stored_width(FIRST_COEF, FIRST);
      localparam integer WIDTH = stored_width(FIRST_COEF + FIRST, GROUP_COEFS);

      zr_mimo_group #(
          .FILT_PAIR(FILT_PAIR),
          .IMAG     (IMAG),
          .GROUP    (group),
          .COEFS    (GROUP_COEFS),
          .LEVELS   (GROUP_LEVELS)
      ) u_group (
          .clk       (clk),
          .group_taps(dot_taps_q[POS+:WIDTH]),
          .group_smp (dot_smp[2*FIRST*ZR_SMP_W+:2*GROUP_COEFS*ZR_SMP_W]),
          .group_csa (dot_csa[group*GROUP_OUTS*ACC_W+:GROUP_OUTS*ACC_W])
      );
    end
  endgenerate

  // Compress the rest of the tree with 3:2 compressors
  // Level 0 holds the registered group outputs and the constant. Each level
  // combines nodes 3i, 3i + 1 and 3i + 2 of the level below into a sum and a
  // carry, and moves the nodes left over to its end. The carry drops its top
  // bit, as the adder width allows.
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer SIZE = tree_size(TREE_IN, level);
      localparam integer PREV_GROUPS = (level == 0) ? 0 : tree_size(TREE_IN, level - 1) / 3;

      for (node = 0; node < SIZE; node = node + 1) begin : g_node
        wire [ACC_W-1:0] value;

        if (level == 0 && node == GROUPS * GROUP_OUTS) begin : g_const
          assign value = CONST_TERM;
        end else if (level == 0) begin : g_csa
          assign value = dot_csa[node*ACC_W+:ACC_W];
        end else if (node >= 2 * PREV_GROUPS) begin : g_pass
          assign value = g_level[level-1].g_node[node+PREV_GROUPS].value;
        end else if (node % 2 == 0) begin : g_sum
          assign value = g_level[level-1].g_node[3*(node/2)].value
              ^ g_level[level-1].g_node[3*(node/2)+1].value
              ^ g_level[level-1].g_node[3*(node/2)+2].value;
        end else begin : g_carry
          wire [ACC_W-2:0] a;
          wire [ACC_W-2:0] b;
          wire [ACC_W-2:0] c;

          assign a = g_level[level-1].g_node[3*(node/2)].value[ACC_W-2:0];
          assign b = g_level[level-1].g_node[3*(node/2)+1].value[ACC_W-2:0];
          assign c = g_level[level-1].g_node[3*(node/2)+2].value[ACC_W-2:0];
          assign value = {(a & b) | (a & c) | (b & c), 1'b0};
        end
      end
    end
  endgenerate

  // Add, round and saturate
  assign dot_total = g_level[LEVELS].g_node[0].value + g_level[LEVELS].g_node[1].value;
  assign dot_quot  = dot_total[ACC_W-1:RND_SHIFT];
  assign dot_ovf   = ~(&dot_quot[QUOT_W-1:ZR_SMP_W-1]) & (|dot_quot[QUOT_W-1:ZR_SMP_W-1]);

  always @(posedge clk) begin
    if (dot_ovf) begin
      dot_z <= {dot_quot[QUOT_W-1], {(ZR_SMP_W - 1) {~dot_quot[QUOT_W-1]}}};
    end else begin
      dot_z <= dot_quot[ZR_SMP_W-1:0];
    end
  end

endmodule
