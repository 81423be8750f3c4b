// Front-end dual path, skew filter of one slot

module zr_fe_dual_tap (
    clk,
    tap_in_s1,
    tap_coef,
    tap_g_s4,
    tap_k_s7
);

  `include "zr_params.vh"

  localparam integer COEF_W = 16;
  localparam integer COEF_FRAC = 14;
  localparam integer TAPS = 4;
  localparam integer SKEW_PROD_W = ZR_SMP_W + COEF_W;
  localparam integer SKEW_SUM_W = SKEW_PROD_W + 2;
  localparam integer SMP_MAX = (1 << (ZR_SMP_W - 1)) - 1;
  localparam integer SMP_MIN = -(1 << (ZR_SMP_W - 1));

  input wire clk;
  input wire tap_in_s1;
  input wire [TAPS*COEF_W-1:0] tap_coef;
  input wire [TAPS*ZR_SMP_W-1:0] tap_g_s4;
  output wire [ZR_SMP_W-1:0] tap_k_s7;

  reg [TAPS*COEF_W-1:0] coef_q;
  reg signed [SKEW_PROD_W-1:0] kprod_s6[0:TAPS-1];
  reg signed [ZR_SMP_W-1:0] k_s7;
  reg signed [SKEW_SUM_W-1:0] sum;
  reg signed [ZR_SMP_W-1:0] k_next;


  // Copy the coefficients as the slot's sample passes the DC stage, three
  // cycles before the first product of the slot is needed.
  always @(posedge clk) begin
    if (tap_in_s1) begin
      coef_q <= tap_coef;
    end
  end

  // filter with the new skew, sample n + 1 first
  always @(posedge clk) begin : multiply_seq
    integer t;
    for (t = 0; t < TAPS; t = t + 1) begin
      kprod_s6[t] <= $signed(coef_q[COEF_W*t+:COEF_W]) * $signed(tap_g_s4[ZR_SMP_W*t+:ZR_SMP_W]);
    end
  end

  always @* begin : round_comb
    integer t;
    sum = $signed({{(SKEW_SUM_W - COEF_FRAC) {1'b0}}, 1'b1, {(COEF_FRAC - 1) {1'b0}}});
    for (t = 0; t < TAPS; t = t + 1) begin
      sum = sum + {{(SKEW_SUM_W - SKEW_PROD_W) {kprod_s6[t][SKEW_PROD_W-1]}}, kprod_s6[t]};
    end
    if ($signed(sum[SKEW_SUM_W-1:COEF_FRAC]) > $signed(SMP_MAX[SKEW_SUM_W-COEF_FRAC-1:0])) begin
      k_next = SMP_MAX[ZR_SMP_W-1:0];
    end else if ($signed(
            sum[SKEW_SUM_W-1:COEF_FRAC]
        ) < $signed(
            SMP_MIN[SKEW_SUM_W-COEF_FRAC-1:0]
        )) begin
      k_next = SMP_MIN[ZR_SMP_W-1:0];
    end else begin
      k_next = sum[COEF_FRAC+:ZR_SMP_W];
    end
  end

  always @(posedge clk) begin
    k_s7 <= k_next;
  end

  assign tap_k_s7 = k_s7;

endmodule
