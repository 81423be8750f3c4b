// Equalizer output component

module zr_mimo_dot #(
    parameter integer FILT_PAIR = 0,
    parameter integer IMAG = 0
) (
    clk,
    dot_taps,
    dot_xi,
    dot_xq,
    dot_yi,
    dot_yq,
    dot_z
);

  `include "zr_params.vh"
  `include "zr_taps.vh"

  localparam integer PAIR_COEFS = 2 * ZR_NTAPS;
  localparam integer FIRST_COEF = 2 * FILT_PAIR * ZR_NTAPS;
  localparam integer SLICE_W = ZR_NTAPS * ZR_SMP_W;
  localparam integer RND_SHIFT = ZR_TAP_FRAC;
  localparam integer GROUPS = 6;
  localparam integer GROUP_COEFS = PAIR_COEFS / GROUPS;

  // Read the tap table
  function automatic integer tap_bw;
    input integer coef;
    begin
      tap_bw = {28'd0, ZR_TAP_BW[4*coef+:4]};
    end
  endfunction

  function automatic integer tap_width;
    input integer coef;
    begin
      tap_width = 1 + {28'd0, ZR_TAP_BW[4*coef+:4]} - {28'd0, ZR_TAP_D[4*coef+:4]};
    end
  endfunction

  // Find a coefficient in the packed taps
  function automatic integer coef_pos;
    input integer local_coef;
    integer k;
    begin
      coef_pos = 0;
      for (k = 0; k < PAIR_COEFS; k = k + 1) begin
        if (k < local_coef) coef_pos = coef_pos + 2 * tap_width(FIRST_COEF + k);
      end
    end
  endfunction

  // Bound the sum of the pair
  function automatic [63:0] max_sum;
    input integer first;
    integer k;
    begin
      max_sum = 64'd1 << (RND_SHIFT - 1);
      for (k = first; k < first + PAIR_COEFS; k = k + 1) begin
        max_sum = max_sum + (64'd2 << (ZR_SMP_W - 1 + tap_width(k) - 1 + ZR_TAP_FRAC - tap_bw(k)));
      end
    end
  endfunction

  function automatic integer bits_for;
    input [63:0] value;
    integer k;
    begin
      bits_for = 0;
      for (k = 0; k < 63; k = k + 1) begin
        if ((64'd1 << k) <= value) bits_for = k + 1;
      end
    end
  endfunction

  localparam integer TAPS_W = coef_pos(PAIR_COEFS);
  localparam integer SUM_BITS = bits_for(max_sum(FIRST_COEF)) + 1;
  localparam integer MIN_ACC_W = RND_SHIFT + ZR_SMP_W + 1;
  localparam integer ACC_W = (SUM_BITS > MIN_ACC_W) ? SUM_BITS : MIN_ACC_W;
  localparam integer QUOT_W = ACC_W - RND_SHIFT;
  localparam [ACC_W-1:0] ROUND_HALF = {{(ACC_W - 1) {1'b0}}, 1'b1} << (RND_SHIFT - 1);

  input wire clk;
  input wire [TAPS_W-1:0] dot_taps;
  input wire [SLICE_W-1:0] dot_xi;
  input wire [SLICE_W-1:0] dot_xq;
  input wire [SLICE_W-1:0] dot_yi;
  input wire [SLICE_W-1:0] dot_yq;
  output reg [ZR_SMP_W-1:0] dot_z;

  wire [GROUPS*ACC_W-1:0] dot_group;
  reg [GROUPS*ACC_W-1:0] dot_group_s1;
  wire [2*ACC_W-1:0] dot_pair;
  reg [ACC_W-1:0] dot_sum_s2;
  reg [ACC_W-1:0] dot_carry_s2;

  // verilator lint_off UNUSEDSIGNAL
  wire [ACC_W-1:0] dot_total;
  // verilator lint_on UNUSEDSIGNAL
  wire [QUOT_W-1:0] dot_quot;
  wire dot_ovf;

  genvar k;

  // Sum products in groups of seven coefficients
  // Each group is one chain of products and adds with no other fanout, so
  // that synthesis extracts it as a single carry-save tree over the partial
  // products with one adder at the end, not as a ripple of adders.
  generate
    for (k = 0; k < PAIR_COEFS; k = k + 1) begin : g_coef
      localparam integer COEF = FIRST_COEF + k;
      localparam integer WIDTH = tap_width(COEF);
      localparam integer SHIFT = ZR_TAP_FRAC - tap_bw(COEF);
      localparam integer POS = coef_pos(k);
      localparam integer ELEM = ZR_NTAPS - 1 - (k % ZR_NTAPS);
      localparam integer POL_Y = k / ZR_NTAPS;

      wire signed [WIDTH-1:0] tap_re;
      wire signed [WIDTH-1:0] tap_im;
      wire signed [ZR_SMP_W-1:0] smp_i;
      wire signed [ZR_SMP_W-1:0] smp_q;
      wire signed [ACC_W-1:0] prod_re;
      wire signed [ACC_W-1:0] prod_im;
      wire signed [ACC_W-1:0] acc_in;
      wire signed [ACC_W-1:0] acc;

      assign tap_re = dot_taps[POS+:WIDTH];
      assign tap_im = dot_taps[POS+WIDTH+:WIDTH];
      assign smp_i = (POL_Y != 0) ? dot_yi[ELEM*ZR_SMP_W+:ZR_SMP_W]
          : dot_xi[ELEM*ZR_SMP_W+:ZR_SMP_W];
      assign smp_q = (POL_Y != 0) ? dot_yq[ELEM*ZR_SMP_W+:ZR_SMP_W]
          : dot_xq[ELEM*ZR_SMP_W+:ZR_SMP_W];

      // Align each product to the common grid
      if (IMAG == 0) begin : g_real
        assign prod_re = (tap_re * smp_i) <<< SHIFT;
        assign prod_im = (tap_im * smp_q) <<< SHIFT;
      end else begin : g_imag
        assign prod_re = (tap_re * smp_q) <<< SHIFT;
        assign prod_im = (tap_im * smp_i) <<< SHIFT;
      end

      if (k == 0) begin : g_round
        assign acc_in = ROUND_HALF;
      end else if (k % GROUP_COEFS == 0) begin : g_start
        assign acc_in = {ACC_W{1'b0}};
      end else begin : g_chain
        assign acc_in = g_coef[k-1].acc;
      end

      if (IMAG == 0) begin : g_sub
        assign acc = acc_in + prod_re - prod_im;
      end else begin : g_add
        assign acc = acc_in + prod_re + prod_im;
      end

      if (k % GROUP_COEFS == GROUP_COEFS - 1) begin : g_group
        assign dot_group[(k/GROUP_COEFS)*ACC_W+:ACC_W] = acc;
      end
    end
  endgenerate

  always @(posedge clk) begin
    dot_group_s1 <= dot_group;
  end

  // Compress to sum and carry
  zr_mimo_csa #(
      .N_IN (GROUPS),
      .N_OUT(2),
      .WIDTH(ACC_W)
  ) u_csa (
      .in_vec (dot_group_s1),
      .out_vec(dot_pair)
  );

  always @(posedge clk) begin
    dot_sum_s2   <= dot_pair[0+:ACC_W];
    dot_carry_s2 <= dot_pair[ACC_W+:ACC_W];
  end

  // Add, round and saturate
  assign dot_total = dot_sum_s2 + dot_carry_s2;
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
