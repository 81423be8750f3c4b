// Equalizer tap group

module zr_mimo_group #(
    parameter integer FILT_PAIR = 0,
    parameter integer IMAG = 0,
    parameter integer GROUP = 0,
    parameter integer COEFS = 6
) (
    clk,
    group_taps,
    group_smp,
    group_csa
);

  `include "zr_params.vh"
  `include "zr_taps.vh"
  `include "zr_taps_fn.vh"

  localparam integer PAIR_FIRST = 2 * FILT_PAIR * ZR_NTAPS;
  localparam integer FIRST_COEF = PAIR_FIRST + GROUP * COEFS;
  localparam integer PRODS = 2 * COEFS;
  localparam integer PIECE_W = 3;
  localparam integer PIECES = ZR_SMP_W / PIECE_W;
  localparam integer TERMS = PIECES * PRODS;
  localparam integer TRIPLES = TERMS / 3;
  localparam integer OUTS = 2 * TRIPLES;

  localparam integer TAPS_W = stored_width(FIRST_COEF, COEFS);
  localparam integer ACC_W = acc_width(PAIR_FIRST);

  input wire clk;
  input wire [TAPS_W-1:0] group_taps;
  input wire [PRODS*ZR_SMP_W-1:0] group_smp;
  output wire [OUTS*ACC_W-1:0] group_csa;

  genvar k;
  genvar piece;
  genvar node;

  // Multiply each tap by the four pieces of its sample
  // A product is kept as four partial products of three sample bits each,
  // the unsigned bits 2:0, 5:3 and 8:6 and the signed bits 11:9, so that
  // each multiplier is only four rows deep and the first stage stays short.
  // Each piece is inverted where the product is subtracted and has its sign
  // bit flipped, so it needs no sign extension. zr_mimo_dot adds the ones of
  // the inversions and the weights of the flipped sign bits as one constant.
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
        wire signed [TERM_W:0] prod;
        // verilator lint_on UNUSEDSIGNAL
        wire [ACC_W-1:0] term;
        reg [ACC_W-1:0] term_q;

        // take the top piece signed and the others unsigned
        if (piece == PIECES - 1) begin : g_top
          assign smp_piece = {smp[ZR_SMP_W-1], smp[ZR_SMP_W-1-:PIECE_W]};
        end else begin : g_low
          assign smp_piece = {1'b0, smp[PIECE_W*piece+:PIECE_W]};
        end

        assign prod = tap * smp_piece;
        assign term = {{(ACC_W - TERM_W) {1'b0}}, prod[TERM_W-1:0] ^ FLIP}
            << (SHIFT + PIECE_W * piece);

        always @(posedge clk) begin
          term_q <= term;
        end
      end
    end
  endgenerate

  // Compress the registered terms in threes
  // Output 2i is the sum and 2i + 1 the carry of terms 3i to 3i + 2, the
  // first level of the tree in zr_mimo_dot. The carry drops its top bit.
  generate
    for (node = 0; node < OUTS; node = node + 1) begin : g_node
      localparam integer TERM_A = 3 * (node / 2);
      localparam integer TERM_B = TERM_A + 1;
      localparam integer TERM_C = TERM_A + 2;

      if (node % 2 == 0) begin : g_sum
        assign group_csa[node*ACC_W+:ACC_W] = g_prod[TERM_A/PIECES].g_piece[TERM_A%PIECES].term_q
            ^ g_prod[TERM_B/PIECES].g_piece[TERM_B%PIECES].term_q
            ^ g_prod[TERM_C/PIECES].g_piece[TERM_C%PIECES].term_q;
      end else begin : g_carry
        wire [ACC_W-2:0] a;
        wire [ACC_W-2:0] b;
        wire [ACC_W-2:0] c;

        assign a = g_prod[TERM_A/PIECES].g_piece[TERM_A%PIECES].term_q[ACC_W-2:0];
        assign b = g_prod[TERM_B/PIECES].g_piece[TERM_B%PIECES].term_q[ACC_W-2:0];
        assign c = g_prod[TERM_C/PIECES].g_piece[TERM_C%PIECES].term_q[ACC_W-2:0];
        assign group_csa[node*ACC_W+:ACC_W] = {(a & b) | (a & c) | (b & c), 1'b0};
      end
    end
  endgenerate

endmodule
