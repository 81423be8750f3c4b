// Front-end dual path, one ADC lane

module zr_fe_dual_lane (
    clk,
    lane_adc,
    lane_pos_s0,
    lane_in_s0,
    lane_in_s1,
    lane_vld,
    lane_dc_en,
    lane_gain,
    lane_coef,
    lane_est_s1,
    lane_k_s7
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer ADC_BUS_W = ZR_SMPS * ZR_ADC_W;
  localparam integer SLOTS = ZR_DUAL_SLOTS;
  localparam integer SLOT_BUS_W = SLOTS * ZR_SMP_W;
  localparam integer POS_W = 8;
  localparam integer DIFF_W = ZR_SMP_W + 1;
  localparam integer GAIN_PROD_W = ZR_SMP_W + ZR_GAIN_W + 1;
  localparam integer COEF_W = 16;
  localparam integer COEF_FRAC = 14;
  localparam integer TAPS = 4;
  localparam integer SKEW_PROD_W = ZR_SMP_W + COEF_W;
  localparam integer SKEW_SUM_W = SKEW_PROD_W + 2;
  localparam integer FIRST = 2;
  localparam integer LAST = SLOTS - 2;
  localparam integer SMP_MAX = (1 << (ZR_SMP_W - 1)) - 1;
  localparam integer SMP_MIN = -(1 << (ZR_SMP_W - 1));
  localparam integer ADC_SCALE_SHIFT = 3;
  localparam integer HIGH_W = ZR_SMP_W * (SLOTS - 1 - LAST);

  input wire clk;
  input wire [ADC_BUS_W-1:0] lane_adc;
  input wire [SLOTS*POS_W-1:0] lane_pos_s0;
  input wire [SLOTS-1:0] lane_in_s0;
  input wire [SLOTS-1:0] lane_in_s1;
  input wire [SLOTS-1:0] lane_vld;
  input wire lane_dc_en;
  input wire [ZR_GAIN_W-1:0] lane_gain;
  input wire [TAPS*COEF_W-1:0] lane_coef;
  input wire [ZR_SMP_W-1:0] lane_est_s1;
  output wire [SLOT_BUS_W-1:0] lane_k_s7;

  reg signed [ZR_SMP_W-1:0] x_s1[0:SLOTS-1];
  reg signed [ZR_SMP_W-1:0] y_s2[0:SLOTS-1];
  reg signed [GAIN_PROD_W-1:0] gprod_s3[0:SLOTS-1];
  reg signed [ZR_SMP_W-1:0] g_s4[0:SLOTS-1];
  reg signed [SKEW_PROD_W-1:0] kprod_s6[FIRST:LAST][0:TAPS-1];
  reg signed [ZR_SMP_W-1:0] k_s7[FIRST:LAST];

  wire signed [ZR_SMP_W-1:0] est = lane_est_s1;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [POS_W-1:0] pos = lane_pos_s0[POS_W*slot+:POS_W];
      wire signed [ZR_ADC_W-1:0] adc = lane_adc[ZR_ADC_W*pos+:ZR_ADC_W];
      wire signed [DIFF_W-1:0] diff = x_s1[slot] - est;
      reg signed [ZR_SMP_W-1:0] y_next;
      // The bits below the rounding point are dropped
      /* verilator lint_off UNUSEDSIGNAL */
      reg signed [GAIN_PROD_W-1:0] gprod_half;
      /* verilator lint_on UNUSEDSIGNAL */
      reg signed [ZR_SMP_W-1:0] g_next;

      // convert the sample of the slot
      always @(posedge clk) begin
        if (lane_in_s0[slot]) begin
          x_s1[slot] <= {
            {(ZR_SMP_W - ZR_ADC_W - ADC_SCALE_SHIFT) {adc[ZR_ADC_W-1]}},
            adc,
            {ADC_SCALE_SHIFT{1'b0}}
          };
        end
      end

      // subtract the estimate of the slot's beat
      always @* begin
        if (!lane_dc_en) begin
          y_next = x_s1[slot];
        end else if (diff > $signed(SMP_MAX[DIFF_W-1:0])) begin
          y_next = SMP_MAX[ZR_SMP_W-1:0];
        end else if (diff < $signed(SMP_MIN[DIFF_W-1:0])) begin
          y_next = SMP_MIN[ZR_SMP_W-1:0];
        end else begin
          y_next = diff[ZR_SMP_W-1:0];
        end
      end

      always @(posedge clk) begin
        if (lane_in_s1[slot]) begin
          y_s2[slot] <= y_next;
        end
      end

      // apply the new gain
      always @(posedge clk) begin
        gprod_s3[slot] <= y_s2[slot] * $signed({1'b0, lane_gain});
      end

      always @* begin
        gprod_half = gprod_s3[slot] +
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
        g_s4[slot] <= lane_vld[slot] ? g_next : {ZR_SMP_W{1'b0}};
      end
    end

    for (slot = FIRST; slot <= LAST; slot = slot + 1) begin : g_skew
      reg signed [SKEW_SUM_W-1:0] sum;
      reg signed [ZR_SMP_W-1:0] k_next;
      integer t;

      // filter with the new skew
      always @(posedge clk) begin
        for (t = 0; t < TAPS; t = t + 1) begin
          kprod_s6[slot][t] <= $signed(lane_coef[COEF_W*t+:COEF_W]) * g_s4[slot+1-t];
        end
      end

      always @* begin
        sum = $signed({{(SKEW_SUM_W - COEF_FRAC) {1'b0}}, 1'b1, {(COEF_FRAC - 1) {1'b0}}});
        for (t = 0; t < TAPS; t = t + 1) begin
          sum = sum + {{(SKEW_SUM_W - SKEW_PROD_W) {kprod_s6[slot][t][SKEW_PROD_W-1]}},
                       kprod_s6[slot][t]};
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
        k_s7[slot] <= k_next;
      end

      assign lane_k_s7[ZR_SMP_W*slot+:ZR_SMP_W] = k_s7[slot];
    end
  endgenerate

  assign lane_k_s7[ZR_SMP_W*FIRST-1:0] = {(ZR_SMP_W * FIRST) {1'b0}};
  assign lane_k_s7[SLOT_BUS_W-1:ZR_SMP_W*(LAST+1)] = {HIGH_W{1'b0}};

endmodule
