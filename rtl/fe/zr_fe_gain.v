// Front-end lane gain, one lane

module zr_fe_gain (
    clk,
    gain_y_s2,
    gain_old,
    gain_new,
    gain_sel_s2,
    gain_g_s4,
    gain_sat_s4
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer SMP_BUS_W = ZR_SMPS * ZR_SMP_W;
  localparam integer PROD_W = ZR_SMP_W + ZR_GAIN_W + 1;
  localparam integer ROUND_W = PROD_W - ZR_GAIN_FRAC;
  localparam integer SMP_MAX = (1 << (ZR_SMP_W - 1)) - 1;
  localparam integer SMP_MIN = -(1 << (ZR_SMP_W - 1));
  localparam [PROD_W-1:0] HALF = {
    {(PROD_W - ZR_GAIN_FRAC) {1'b0}}, 1'b1, {(ZR_GAIN_FRAC - 1) {1'b0}}
  };

  input wire clk;
  input wire [SMP_BUS_W-1:0] gain_y_s2;
  input wire [ZR_GAIN_W-1:0] gain_old;
  input wire [ZR_GAIN_W-1:0] gain_new;
  input wire [ZR_SMPS-1:0] gain_sel_s2;
  output wire [SMP_BUS_W-1:0] gain_g_s4;
  output wire [ZR_SMPS-1:0] gain_sat_s4;

  reg signed [PROD_W-1:0] prod_s3[0:ZR_SMPS-1];
  reg signed [ZR_SMP_W-1:0] g_s4[0:ZR_SMPS-1];
  reg [ZR_SMPS-1:0] sat_s4;

  reg signed [ZR_GAIN_W:0] gain_s2[0:ZR_SMPS-1];
  // The bits below the rounding point are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [PROD_W-1:0] prod_half;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [ROUND_W-1:0] rounded;
  reg signed [ZR_SMP_W-1:0] g_next[0:ZR_SMPS-1];
  reg [ZR_SMPS-1:0] sat_next;


  // pick the gain of each sample
  always @* begin : gain_comb
    integer s;
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      gain_s2[s] = {1'b0, gain_sel_s2[s] ? gain_new : gain_old};
    end
  end

  // multiply
  always @(posedge clk) begin : multiply_seq
    integer s;
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      prod_s3[s] <= $signed(gain_y_s2[ZR_SMP_W*s+:ZR_SMP_W]) * gain_s2[s];
    end
  end

  // round to Q2.9 and saturate
  always @* begin : round_comb
    integer s;
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      prod_half = prod_s3[s] + $signed(HALF);
      rounded   = prod_half[PROD_W-1:ZR_GAIN_FRAC];
      if (rounded > $signed(SMP_MAX[ROUND_W-1:0])) begin
        g_next[s]   = SMP_MAX[ZR_SMP_W-1:0];
        sat_next[s] = 1'b1;
      end else if (rounded < $signed(SMP_MIN[ROUND_W-1:0])) begin
        g_next[s]   = SMP_MIN[ZR_SMP_W-1:0];
        sat_next[s] = 1'b1;
      end else begin
        g_next[s]   = rounded[ZR_SMP_W-1:0];
        sat_next[s] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin : gain_out_seq
    integer s;
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      g_s4[s] <= g_next[s];
    end
    sat_s4 <= sat_next;
  end

  genvar k;
  generate
    for (k = 0; k < ZR_SMPS; k = k + 1) begin : g_out
      assign gain_g_s4[ZR_SMP_W*k+:ZR_SMP_W] = g_s4[k];
    end
  endgenerate
  assign gain_sat_s4 = sat_s4;

endmodule
