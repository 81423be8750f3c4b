// Front-end fractional skew filter, one sample

module zr_fe_skew_filter (
    clk,
    filter_win_s5,
    filter_coef_s5,
    filter_k_s7
);

  `include "zr_params.vh"

  localparam integer TAPS = 4;
  localparam integer COEF_W = 16;
  localparam integer COEF_FRAC = 14;
  localparam integer COEF_BUS_W = TAPS * COEF_W;
  localparam integer WIN_W = TAPS * ZR_SMP_W;
  localparam integer PROD_W = ZR_SMP_W + COEF_W;
  localparam integer SUM_W = PROD_W + 2;
  localparam integer ROUND_W = SUM_W - COEF_FRAC;
  localparam integer SMP_MAX = (1 << (ZR_SMP_W - 1)) - 1;
  localparam integer SMP_MIN = -(1 << (ZR_SMP_W - 1));
  localparam [SUM_W-1:0] HALF = {{(SUM_W - COEF_FRAC) {1'b0}}, 1'b1, {(COEF_FRAC - 1) {1'b0}}};

  input wire clk;
  input wire [WIN_W-1:0] filter_win_s5;
  input wire [COEF_BUS_W-1:0] filter_coef_s5;
  output reg [ZR_SMP_W-1:0] filter_k_s7;

  reg signed [PROD_W-1:0] prod_s6[0:TAPS-1];

  reg signed [SUM_W-1:0] sum;
  reg signed [ROUND_W-1:0] rounded;
  reg signed [ZR_SMP_W-1:0] k_next;


  // multiply by the taps, the latest sample by the first
  always @(posedge clk) begin : multiply_seq
    integer t;
    for (t = 0; t < TAPS; t = t + 1) begin
      prod_s6[t] <= $signed(filter_coef_s5[COEF_W*t+:COEF_W]) *
          $signed(filter_win_s5[ZR_SMP_W*(TAPS-1-t)+:ZR_SMP_W]);
    end
  end

  // sum, round and saturate
  always @* begin : round_comb
    integer t;
    sum = $signed(HALF);
    for (t = 0; t < TAPS; t = t + 1) begin
      sum = sum + {{(SUM_W - PROD_W) {prod_s6[t][PROD_W-1]}}, prod_s6[t]};
    end
    rounded = sum[SUM_W-1:COEF_FRAC];
    if (rounded > $signed(SMP_MAX[ROUND_W-1:0])) begin
      k_next = SMP_MAX[ZR_SMP_W-1:0];
    end else if (rounded < $signed(SMP_MIN[ROUND_W-1:0])) begin
      k_next = SMP_MIN[ZR_SMP_W-1:0];
    end else begin
      k_next = rounded[ZR_SMP_W-1:0];
    end
  end

  always @(posedge clk) begin
    filter_k_s7 <= k_next;
  end

endmodule
