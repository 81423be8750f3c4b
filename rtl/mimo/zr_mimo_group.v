// Equalizer tap group

module zr_mimo_group #(
    parameter integer FILT_PAIR = 0,
    parameter integer IMAG = 0,
    parameter integer GROUP = 0,
    parameter integer COEFS = 6,
    parameter integer LEVELS = 6
) (
    clk,
    group_taps,
    group_smp,
    group_csa
);

  `include "zr_params.vh"
  `include "zr_taps.vh"
  `include "zr_taps_fn.vh"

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

  localparam integer PAIR_FIRST = 2 * FILT_PAIR * ZR_NTAPS;
  localparam integer FIRST_COEF = PAIR_FIRST + GROUP * COEFS;
  localparam integer PRODS = 2 * COEFS;
  localparam integer PIECE_W = 3;
  localparam integer PIECES = ZR_SMP_W / PIECE_W;
  localparam integer TERMS = PIECES * PRODS;
  localparam integer OUTS = tree_size(TERMS, LEVELS);

  localparam integer TAPS_W = stored_width(FIRST_COEF, COEFS);
  localparam integer ACC_W = acc_width(PAIR_FIRST);

  input wire clk;
  input wire [TAPS_W-1:0] group_taps;
  input wire [PRODS*ZR_SMP_W-1:0] group_smp;
  output wire [OUTS*ACC_W-1:0] group_csa;

  wire [TERMS*ACC_W-1:0] group_terms;

  genvar k;
  genvar piece;
  genvar level;
  genvar node;

  // Multiply each tap by the four pieces of its sample
  // A product is kept as four partial products of three sample bits each,
  // the unsigned bits 2:0, 5:3 and 8:6 and the signed bits 11:9, so that
  // each multiplier is only four rows deep. Each piece is inverted where the
  // product is subtracted and has its sign bit flipped, so it needs no sign
  // extension. zr_mimo_dot adds the ones of the inversions and the weights
  // of the flipped sign bits as one constant.
  generate
    for (k = 0; k < PRODS; k = k + 1) begin : g_prod
      localparam integer COEF = FIRST_COEF + k / 2;
      localparam integer WIDTH = tap_width(COEF);
      localparam integer TERM_W = WIDTH + PIECE_W;
      localparam integer SHIFT = ZR_TAP_FRAC - tap_bw(COEF);
      localparam integer POS = stored_width(FIRST_COEF, k / 2) + (k % 2) * WIDTH;
      localparam integer NEGATED = (IMAG == 0 && k % 2 == 1) ? 1 : 0;
      localparam [TERM_W-1:0] SIGN_BIT = {1'b1, {(TERM_W - 1) {1'b0}}};
      localparam [TERM_W-1:0] FLIP = (NEGATED != 0) ? ~SIGN_BIT : SIGN_BIT;

      wire signed [WIDTH-1:0] tap;
      wire [ZR_SMP_W-1:0] smp;

      assign tap = group_taps[POS+:WIDTH];
      assign smp = group_smp[k*ZR_SMP_W+:ZR_SMP_W];

      for (piece = 0; piece < PIECES; piece = piece + 1) begin : g_piece
        wire signed [PIECE_W:0] smp_piece;
        // verilator lint_off UNUSEDSIGNAL
        wire signed [ TERM_W:0] prod;
        // verilator lint_on UNUSEDSIGNAL

        // take the top piece signed and the others unsigned
        if (piece == PIECES - 1) begin : g_top
          assign smp_piece = {smp[ZR_SMP_W-1], smp[ZR_SMP_W-1-:PIECE_W]};
        end else begin : g_low
          assign smp_piece = {1'b0, smp[PIECE_W*piece+:PIECE_W]};
        end

        assign prod = tap * smp_piece;
        assign group_terms[(k*PIECES+piece)*ACC_W+:ACC_W] =
            {{(ACC_W - TERM_W) {1'b0}}, prod[TERM_W-1:0] ^ FLIP} << (SHIFT + PIECE_W * piece);
      end
    end
  endgenerate

  // Compress the terms with 3:2 compressors
  // Level 0 holds the terms. Each level combines nodes 3i, 3i + 1 and 3i + 2
  // of the level below into a sum and a carry, and moves the nodes left over
  // to its end. The carry drops its top bit, as the adder width allows. The
  // vectors of the last level are the registered outputs of the group.
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer SIZE = tree_size(TERMS, level);
      localparam integer PREV_GROUPS = (level == 0) ? 0 : tree_size(TERMS, level - 1) / 3;

      for (node = 0; node < SIZE; node = node + 1) begin : g_node
        wire [ACC_W-1:0] value;

        if (level == 0) begin : g_term
          assign value = group_terms[node*ACC_W+:ACC_W];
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

  // Register the group outputs
  generate
    for (node = 0; node < OUTS; node = node + 1) begin : g_out
      reg [ACC_W-1:0] csa_q;

      always @(posedge clk) begin
        csa_q <= g_level[LEVELS].g_node[node].value;
      end

      assign group_csa[node*ACC_W+:ACC_W] = csa_q;
    end
  endgenerate

endmodule
