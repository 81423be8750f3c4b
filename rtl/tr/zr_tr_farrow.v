// Farrow interpolator, one lane

module zr_tr_farrow (
    clk,
    rst_n,
    farrow_in,
    vld_in,
    coef_s2,
    farrow_y_s4
);

  `include "zr_params.vh"

  localparam integer SMP_BUS_W = ZR_SMPS * ZR_SMP_W;
  localparam integer TAPS = 4;
  localparam integer COEF_W = 18;
  localparam integer COEF_BUS_W = TAPS * COEF_W;
  localparam integer COEF_FRAC = 16;
  localparam integer PROD_W = COEF_W + ZR_SMP_W;
  localparam integer SUM_W = PROD_W + 2;
  localparam integer ROUND_W = SUM_W - COEF_FRAC;
  localparam integer SUM_HALF = 1 << (COEF_FRAC - 1);
  localparam integer WIN_LEN = ZR_SMPS + TAPS - 1;
  localparam integer SMP_MAX = (1 << (ZR_SMP_W - 1)) - 1;
  localparam integer SMP_MIN = -(1 << (ZR_SMP_W - 1));

  input wire clk;
  input wire rst_n;
  input wire [SMP_BUS_W-1:0] farrow_in;
  input wire vld_in;
  input wire [COEF_BUS_W-1:0] coef_s2;
  output wire [SMP_BUS_W-1:0] farrow_y_s4;

  reg [SMP_BUS_W-1:0] next_s1;
  reg next_vld_s1;
  reg [SMP_BUS_W-1:0] cur_s2;
  reg cur_vld_s2;
  reg signed [ZR_SMP_W-1:0] back_s2;
  reg signed [PROD_W-1:0] prod_s3[0:TAPS*ZR_SMPS-1];
  reg signed [ZR_SMP_W-1:0] y_s4[0:ZR_SMPS-1];

  reg signed [ZR_SMP_W-1:0] window[0:WIN_LEN-1];
  reg signed [COEF_W-1:0] coef[0:TAPS-1];
  reg signed [PROD_W-1:0] prod[0:TAPS*ZR_SMPS-1];
  reg signed [SUM_W-1:0] sum[0:ZR_SMPS-1];
  reg signed [ROUND_W-1:0] rounded[0:ZR_SMPS-1];
  reg signed [ZR_SMP_W-1:0] y_next[0:ZR_SMPS-1];

  integer s;
  integer k;

  // hold the next and current beats
  always @(posedge clk) begin
    next_s1 <= farrow_in;
    cur_s2  <= next_s1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_vld_s1 <= 1'b0;
      cur_vld_s2  <= 1'b0;
      back_s2     <= {ZR_SMP_W{1'b0}};
    end else begin
      next_vld_s1 <= vld_in;
      cur_vld_s2  <= next_vld_s1;
      if (cur_vld_s2) begin
        back_s2 <= cur_s2[SMP_BUS_W-1-:ZR_SMP_W];
      end else begin
        back_s2 <= {ZR_SMP_W{1'b0}};
      end
    end
  end

  // assemble the window
  always @* begin
    window[0] = back_s2;
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      window[s+1] = cur_s2[ZR_SMP_W*s+:ZR_SMP_W];
    end
    for (s = 0; s < TAPS - 2; s = s + 1) begin
      if (next_vld_s1) begin
        window[ZR_SMPS+1+s] = next_s1[ZR_SMP_W*s+:ZR_SMP_W];
      end else begin
        window[ZR_SMPS+1+s] = {ZR_SMP_W{1'b0}};
      end
    end
  end

  // multiply by the weights
  always @* begin
    for (k = 0; k < TAPS; k = k + 1) begin
      coef[k] = coef_s2[COEF_W*k+:COEF_W];
    end
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      for (k = 0; k < TAPS; k = k + 1) begin
        prod[TAPS*s+k] = coef[k] * window[s+k];
      end
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < TAPS * ZR_SMPS; s = s + 1) begin
      prod_s3[s] <= prod[s];
    end
  end

  // sum, round and saturate
  always @* begin
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      sum[s] = SUM_HALF[SUM_W-1:0];
      for (k = 0; k < TAPS; k = k + 1) begin
        sum[s] = sum[s] + {{(SUM_W - PROD_W) {prod_s3[TAPS*s+k][PROD_W-1]}}, prod_s3[TAPS*s+k]};
      end
      rounded[s] = sum[s][SUM_W-1:COEF_FRAC];
      if (rounded[s] > $signed(SMP_MAX[ROUND_W-1:0])) begin
        y_next[s] = SMP_MAX[ZR_SMP_W-1:0];
      end else if (rounded[s] < $signed(SMP_MIN[ROUND_W-1:0])) begin
        y_next[s] = SMP_MIN[ZR_SMP_W-1:0];
      end else begin
        y_next[s] = rounded[s][ZR_SMP_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      y_s4[s] <= y_next[s];
    end
  end

  genvar g;
  generate
    for (g = 0; g < ZR_SMPS; g = g + 1) begin : g_out
      assign farrow_y_s4[ZR_SMP_W*g+:ZR_SMP_W] = y_s4[g];
    end
  endgenerate

endmodule
