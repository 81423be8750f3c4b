// Farrow interpolator, one sample pair

module zr_tr_farrow_pair (
    clk,
    pair_win_s1,
    pair_coef_s1,
    pair_y_s4
);

  `include "zr_params.vh"
  `include "zr_farrow.vh"

  localparam integer PAIR_SMPS = 2;
  localparam integer WIN_LEN = PAIR_SMPS + TAPS - 1;
  localparam integer WIN_BUS_W = WIN_LEN * ZR_SMP_W;
  localparam integer OUT_BUS_W = PAIR_SMPS * ZR_SMP_W;

  input wire clk;
  input wire [WIN_BUS_W-1:0] pair_win_s1;
  input wire [COEF_BUS_W-1:0] pair_coef_s1;
  output wire [OUT_BUS_W-1:0] pair_y_s4;

  reg [WIN_BUS_W-1:0] win_s2;
  reg [COEF_BUS_W-1:0] coef_s2;
  reg signed [PROD_W-1:0] prod_s3[0:TAPS*PAIR_SMPS-1];
  reg signed [ZR_SMP_W-1:0] y_s4[0:PAIR_SMPS-1];

  reg signed [ZR_SMP_W-1:0] window[0:WIN_LEN-1];
  reg signed [COEF_W-1:0] coef[0:TAPS-1];
  reg signed [PROD_W-1:0] prod[0:TAPS*PAIR_SMPS-1];
  reg signed [SUM_W-1:0] sum[0:PAIR_SMPS-1];
  reg signed [ZR_SMP_W-1:0] y_next[0:PAIR_SMPS-1];


  // Register the window and a copy of the weights in every pair, so that
  // each multiplier starts from a register next to it. The weights arrive a
  // cycle early for this.
  always @(posedge clk) begin
    win_s2  <= pair_win_s1;
    coef_s2 <= pair_coef_s1;
  end

  // multiply by the weights
  always @* begin : weight_comb
    integer s;
    integer k;
    for (s = 0; s < WIN_LEN; s = s + 1) begin
      window[s] = win_s2[ZR_SMP_W*s+:ZR_SMP_W];
    end
    for (k = 0; k < TAPS; k = k + 1) begin
      coef[k] = coef_s2[COEF_W*k+:COEF_W];
    end
    for (s = 0; s < PAIR_SMPS; s = s + 1) begin
      for (k = 0; k < TAPS; k = k + 1) begin
        prod[TAPS*s+k] = coef[k] * window[s+k];
      end
    end
  end

  always @(posedge clk) begin : prod_seq
    integer s;
    for (s = 0; s < TAPS * PAIR_SMPS; s = s + 1) begin
      prod_s3[s] <= prod[s];
    end
  end

  // sum, round and saturate
  always @* begin : round_comb
    integer s;
    integer k;
    for (s = 0; s < PAIR_SMPS; s = s + 1) begin
      sum[s] = SUM_HALF[SUM_W-1:0];
      for (k = 0; k < TAPS; k = k + 1) begin
        sum[s] = sum[s] + {{(SUM_W - PROD_W) {prod_s3[TAPS*s+k][PROD_W-1]}}, prod_s3[TAPS*s+k]};
      end
      y_next[s] = farrow_sample(sum[s]);
    end
  end

  always @(posedge clk) begin : y_seq
    integer s;
    for (s = 0; s < PAIR_SMPS; s = s + 1) begin
      y_s4[s] <= y_next[s];
    end
  end

  genvar g;
  generate
    for (g = 0; g < PAIR_SMPS; g = g + 1) begin : g_out
      assign pair_y_s4[ZR_SMP_W*g+:ZR_SMP_W] = y_s4[g];
    end
  endgenerate

endmodule
