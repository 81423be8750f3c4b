// Front-end dual path, one sample slot

module zr_fe_dual_smp (
    clk,
    smp_adc_s0,
    smp_in_s0,
    smp_in_s1,
    smp_vld,
    smp_dc_en,
    smp_gain,
    smp_est_s1,
    smp_g_s4
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer DIFF_W = ZR_SMP_W + 1;
  localparam integer GAIN_PROD_W = ZR_SMP_W + ZR_GAIN_W + 1;
  localparam integer SMP_MAX = (1 << (ZR_SMP_W - 1)) - 1;
  localparam integer SMP_MIN = -(1 << (ZR_SMP_W - 1));
  localparam integer ADC_SCALE_SHIFT = 3;

  input wire clk;
  input wire [ZR_ADC_W-1:0] smp_adc_s0;
  input wire smp_in_s0;
  input wire smp_in_s1;
  input wire smp_vld;
  input wire smp_dc_en;
  input wire [ZR_GAIN_W-1:0] smp_gain;
  input wire [ZR_SMP_W-1:0] smp_est_s1;
  output wire [ZR_SMP_W-1:0] smp_g_s4;

  reg dc_en_s1;
  reg [ZR_GAIN_W-1:0] gain_s1;
  reg signed [ZR_SMP_W-1:0] x_s1;
  reg signed [ZR_SMP_W-1:0] y_s2;
  reg signed [GAIN_PROD_W-1:0] gprod_s3;
  reg signed [ZR_SMP_W-1:0] g_s4;
  reg signed [ZR_SMP_W-1:0] y_next;
  // The bits below the rounding point are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [GAIN_PROD_W-1:0] gprod_half;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [ZR_SMP_W-1:0] g_next;

  wire signed [ZR_ADC_W-1:0] adc = smp_adc_s0;
  wire signed [DIFF_W-1:0] diff = x_s1 - $signed(smp_est_s1);

  // Take the new settings into every slot with its sample, so that the shared
  // setting drives one flop per slot and not every multiplier.
  always @(posedge clk) begin
    if (smp_in_s0) begin
      dc_en_s1 <= smp_dc_en;
      gain_s1  <= smp_gain;
    end
  end

  // convert the sample of the slot
  always @(posedge clk) begin
    if (smp_in_s0) begin
      x_s1 <= {
        {(ZR_SMP_W - ZR_ADC_W - ADC_SCALE_SHIFT) {adc[ZR_ADC_W-1]}}, adc, {ADC_SCALE_SHIFT{1'b0}}
      };
    end
  end

  // subtract the estimate of the slot's beat
  always @* begin
    if (!dc_en_s1) begin
      y_next = x_s1;
    end else if (diff > $signed(SMP_MAX[DIFF_W-1:0])) begin
      y_next = SMP_MAX[ZR_SMP_W-1:0];
    end else if (diff < $signed(SMP_MIN[DIFF_W-1:0])) begin
      y_next = SMP_MIN[ZR_SMP_W-1:0];
    end else begin
      y_next = diff[ZR_SMP_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (smp_in_s1) begin
      y_s2 <= y_next;
    end
  end

  // apply the new gain
  always @(posedge clk) begin
    gprod_s3 <= y_s2 * $signed({1'b0, gain_s1});
  end

  always @* begin
    gprod_half = gprod_s3 +
        $signed({{(GAIN_PROD_W - ZR_GAIN_FRAC) {1'b0}}, 1'b1, {(ZR_GAIN_FRAC - 1) {1'b0}}});
    if ($signed(
            gprod_half[GAIN_PROD_W-1:ZR_GAIN_FRAC]
        ) > $signed(
            SMP_MAX[GAIN_PROD_W-ZR_GAIN_FRAC-1:0]
        )) begin
      g_next = SMP_MAX[ZR_SMP_W-1:0];
    end else if ($signed(
            gprod_half[GAIN_PROD_W-1:ZR_GAIN_FRAC]
        ) < $signed(
            SMP_MIN[GAIN_PROD_W-ZR_GAIN_FRAC-1:0]
        )) begin
      g_next = SMP_MIN[ZR_SMP_W-1:0];
    end else begin
      g_next = gprod_half[ZR_GAIN_FRAC+:ZR_SMP_W];
    end
  end

  // zero the samples of invalid beats
  always @(posedge clk) begin
    g_s4 <= smp_vld ? g_next : {ZR_SMP_W{1'b0}};
  end

  assign smp_g_s4 = g_s4;

endmodule
