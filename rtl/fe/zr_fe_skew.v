// Front-end fractional skew filter, one lane

module zr_fe_skew (
    clk,
    skew_g_s4,
    skew_vld_s4,
    skew_vld_s5,
    skew_mu_old_s4,
    skew_mu_new_s4,
    skew_sel_s4,
    skew_k_s7
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer SMP_BUS_W = ZR_SMPS * ZR_SMP_W;
  localparam integer TAPS = 4;
  localparam integer COEF_W = 16;
  localparam integer COEF_FRAC = 14;
  localparam integer MU_W = ZR_SKEW_W;
  localparam integer EXT = ZR_SMPS + 3;
  localparam integer PROD_W = ZR_SMP_W + COEF_W;
  localparam integer SUM_W = PROD_W + 2;
  localparam integer ROUND_W = SUM_W - COEF_FRAC;
  localparam integer SMP_MAX = (1 << (ZR_SMP_W - 1)) - 1;
  localparam integer SMP_MIN = -(1 << (ZR_SMP_W - 1));
  localparam [SUM_W-1:0] HALF = {{(SUM_W - COEF_FRAC) {1'b0}}, 1'b1, {(COEF_FRAC - 1) {1'b0}}};

  input wire clk;
  input wire [SMP_BUS_W-1:0] skew_g_s4;
  input wire skew_vld_s4;
  input wire skew_vld_s5;
  input wire [MU_W-1:0] skew_mu_old_s4;
  input wire [MU_W-1:0] skew_mu_new_s4;
  input wire [ZR_SMPS-1:0] skew_sel_s4;
  output wire [SMP_BUS_W-1:0] skew_k_s7;

  reg signed [ZR_SMP_W-1:0] g_s5[0:ZR_SMPS-1];
  reg signed [ZR_SMP_W-1:0] tail_q[0:1];
  reg signed [PROD_W-1:0] prod_s6[0:ZR_SMPS-1][0:TAPS-1];
  reg signed [ZR_SMP_W-1:0] k_s7[0:ZR_SMPS-1];

  reg [TAPS*COEF_W-1:0] coef_s5[0:ZR_SMPS-1];

  wire [TAPS*COEF_W-1:0] coef_old;
  wire [TAPS*COEF_W-1:0] coef_new;
  reg signed [ZR_SMP_W-1:0] ext[0:EXT-1];
  reg signed [SUM_W-1:0] sum;
  reg signed [ROUND_W-1:0] rounded;
  reg signed [ZR_SMP_W-1:0] k_next[0:ZR_SMPS-1];


  // look up both coefficient sets
  zr_fe_skew_table u_table_old (
      .table_mu  (skew_mu_old_s4),
      .table_coef(coef_old)
  );

  zr_fe_skew_table u_table_new (
      .table_mu  (skew_mu_new_s4),
      .table_coef(coef_new)
  );

  // pick the set of each sample a cycle ahead of the multipliers
  always @(posedge clk) begin : coef_seq
    integer s;
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      coef_s5[s] <= skew_sel_s4[s] ? coef_new : coef_old;
    end
  end

  // hold the beat one cycle for its look-ahead sample
  always @(posedge clk) begin : beat_hold_seq
    integer s;
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      g_s5[s] <= skew_g_s4[ZR_SMP_W*s+:ZR_SMP_W];
    end
  end

  // keep the last two samples of a valid beat
  always @(posedge clk) begin
    tail_q[0] <= skew_vld_s5 ? g_s5[ZR_SMPS-2] : {ZR_SMP_W{1'b0}};
    tail_q[1] <= skew_vld_s5 ? g_s5[ZR_SMPS-1] : {ZR_SMP_W{1'b0}};
  end

  // line up history, beat and look-ahead
  always @* begin : line_up_comb
    integer s;
    ext[0] = tail_q[0];
    ext[1] = tail_q[1];
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      ext[s+2] = g_s5[s];
    end
    ext[EXT-1] = skew_vld_s4 ? $signed(skew_g_s4[0+:ZR_SMP_W]) : {ZR_SMP_W{1'b0}};
  end

  // multiply by the taps of each sample
  always @(posedge clk) begin : multiply_seq
    integer s;
    integer t;
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      for (t = 0; t < TAPS; t = t + 1) begin
        prod_s6[s][t] <= $signed(coef_s5[s][COEF_W*t+:COEF_W]) * ext[s+3-t];
      end
    end
  end

  // sum, round and saturate
  always @* begin : round_comb
    integer s;
    integer t;
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      sum = $signed(HALF);
      for (t = 0; t < TAPS; t = t + 1) begin
        sum = sum + {{(SUM_W - PROD_W) {prod_s6[s][t][PROD_W-1]}}, prod_s6[s][t]};
      end
      rounded = sum[SUM_W-1:COEF_FRAC];
      if (rounded > $signed(SMP_MAX[ROUND_W-1:0])) begin
        k_next[s] = SMP_MAX[ZR_SMP_W-1:0];
      end else if (rounded < $signed(SMP_MIN[ROUND_W-1:0])) begin
        k_next[s] = SMP_MIN[ZR_SMP_W-1:0];
      end else begin
        k_next[s] = rounded[ZR_SMP_W-1:0];
      end
    end
  end

  always @(posedge clk) begin : skew_out_seq
    integer s;
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      k_s7[s] <= k_next[s];
    end
  end

  genvar k;
  generate
    for (k = 0; k < ZR_SMPS; k = k + 1) begin : g_out
      assign skew_k_s7[ZR_SMP_W*k+:ZR_SMP_W] = k_s7[k];
    end
  endgenerate

endmodule
