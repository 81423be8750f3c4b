// Front-end dual path

module zr_fe_dual (
    clk,
    rst_n,
    adc_xi,
    adc_xq,
    adc_yi,
    adc_yq,
    csr_sb,
    csr_dc_en,
    csr_gain_xi,
    csr_gain_xq,
    csr_gain_yi,
    csr_gain_yq,
    csr_skew_x,
    csr_skew_y,
    csr_gs_en,
    dual_est_s1,
    dual_gi_x_s7,
    dual_gq_x_s7,
    dual_cross_x_s7,
    dual_gi_y_s7,
    dual_gq_y_s7,
    dual_cross_y_s7,
    fe_dual_xi,
    fe_dual_xq,
    fe_dual_yi,
    fe_dual_yq
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer ADC_BUS_W = ZR_SMPS * ZR_ADC_W;
  localparam integer SLOTS = ZR_DUAL_SLOTS;
  localparam integer SLOT_BUS_W = SLOTS * ZR_SMP_W;
  localparam integer ADC_LANES = 4;
  localparam integer BASE_W = 9;
  localparam integer POS_W = 8;
  localparam integer DIFF_W = ZR_SMP_W + 1;
  localparam integer GAIN_PROD_W = ZR_SMP_W + ZR_GAIN_W + 1;
  localparam integer COEF_W = 16;
  localparam integer COEF_FRAC = 14;
  localparam integer TAPS = 4;
  localparam integer SKEW_PROD_W = ZR_SMP_W + COEF_W;
  localparam integer SKEW_SUM_W = SKEW_PROD_W + 2;
  localparam integer CROSS_W = 18;
  localparam integer PI_W = ZR_SMP_W + ZR_GAIN_W + 1;
  localparam integer PA_W = ZR_SMP_W + CROSS_W;
  localparam integer PQ_W = PA_W + 1;
  localparam integer FIRST = 2;
  localparam integer LAST = SLOTS - 2;
  localparam integer SMP_MAX = (1 << (ZR_SMP_W - 1)) - 1;
  localparam integer SMP_MIN = -(1 << (ZR_SMP_W - 1));
  localparam integer ADC_SCALE_SHIFT = 3;
  localparam [BASE_W-1:0] BEAT_SMPS = ZR_SMPS[BASE_W-1:0];
  localparam [BASE_W-1:0] LAST_SLOT = SLOTS[BASE_W-1:0] - 1'b1;
  localparam integer HIGH_W = ZR_SMP_W * (SLOTS - 1 - LAST);

  input wire clk;
  input wire rst_n;
  input wire [ADC_BUS_W-1:0] adc_xi;
  input wire [ADC_BUS_W-1:0] adc_xq;
  input wire [ADC_BUS_W-1:0] adc_yi;
  input wire [ADC_BUS_W-1:0] adc_yq;
  input wire [ZR_SB_W-1:0] csr_sb;
  input wire csr_dc_en;
  input wire [ZR_GAIN_W-1:0] csr_gain_xi;
  input wire [ZR_GAIN_W-1:0] csr_gain_xq;
  input wire [ZR_GAIN_W-1:0] csr_gain_yi;
  input wire [ZR_GAIN_W-1:0] csr_gain_yq;
  input wire [ZR_SKEW_W-1:0] csr_skew_x;
  input wire [ZR_SKEW_W-1:0] csr_skew_y;
  input wire csr_gs_en;
  input wire [ADC_LANES*ZR_SMP_W-1:0] dual_est_s1;
  input wire [ZR_GAIN_W-1:0] dual_gi_x_s7;
  input wire [ZR_GAIN_W-1:0] dual_gq_x_s7;
  input wire [CROSS_W-1:0] dual_cross_x_s7;
  input wire [ZR_GAIN_W-1:0] dual_gi_y_s7;
  input wire [ZR_GAIN_W-1:0] dual_gq_y_s7;
  input wire [CROSS_W-1:0] dual_cross_y_s7;
  output wire [SLOT_BUS_W-1:0] fe_dual_xi;
  output wire [SLOT_BUS_W-1:0] fe_dual_xq;
  output wire [SLOT_BUS_W-1:0] fe_dual_yi;
  output wire [SLOT_BUS_W-1:0] fe_dual_yq;

  // slot tracking
  reg signed [BASE_W-1:0] dual_base_q;
  reg dual_act_q;
  reg [SLOTS-1:0] dual_in_s1;
  reg [SLOTS-1:0] dual_in_q[2:7];
  reg [SLOTS-1:0] dual_vld_q;

  // settings of the new side, taken at the scmt beat
  reg dual_dc_en_q;
  reg [ZR_GAIN_W-1:0] dual_gain_q[0:ADC_LANES-1];
  reg [ZR_SKEW_W-1:0] dual_mu_q[0:ADC_LANES-1];
  reg dual_gs_en_q;

  reg signed [BASE_W-1:0] dual_base_now;
  reg dual_act_now;
  reg [SLOTS-1:0] dual_in_s0;
  reg [POS_W-1:0] dual_pos_s0[0:SLOTS-1];
  reg signed [BASE_W-1:0] dual_base_next;
  reg signed [BASE_W-1:0] dual_pos_wide;

  wire dual_scmt_s0 = csr_sb[ZR_SB_SCMT];
  wire [ZR_SOFF_W-1:0] dual_soff_s0 = csr_sb[ZR_SB_SOFF_LSB+:ZR_SOFF_W];
  wire [ADC_BUS_W-1:0] dual_adc[0:ADC_LANES-1];
  wire [ZR_GAIN_W-1:0] dual_gain_new[0:ADC_LANES-1];

  integer c;
  integer lane;
  integer stage;

  assign dual_adc[0] = adc_xi;
  assign dual_adc[1] = adc_xq;
  assign dual_adc[2] = adc_yi;
  assign dual_adc[3] = adc_yq;
  assign dual_gain_new[0] = csr_gain_xi;
  assign dual_gain_new[1] = csr_gain_xq;
  assign dual_gain_new[2] = csr_gain_yi;
  assign dual_gain_new[3] = csr_gain_yq;

  // find the slots of the beat on adc_*
  always @* begin
    dual_base_now = dual_scmt_s0 ? $signed({{(BASE_W - ZR_SOFF_W) {1'b0}}, dual_soff_s0}) :
        dual_base_q;
    dual_act_now = dual_scmt_s0 || dual_act_q;
    dual_base_next = dual_base_now - $signed(BEAT_SMPS);
    for (c = 0; c < SLOTS; c = c + 1) begin
      dual_pos_wide = dual_base_now + $signed(c[BASE_W-1:0]);
      dual_in_s0[c] = dual_act_now && !dual_pos_wide[BASE_W-1] &&
          (dual_pos_wide < $signed(BEAT_SMPS));
      dual_pos_s0[c] = dual_in_s0[c] ? dual_pos_wide[POS_W-1:0] : {POS_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dual_base_q <= {BASE_W{1'b0}};
      dual_act_q  <= 1'b0;
      dual_in_s1  <= {SLOTS{1'b0}};
      for (stage = 2; stage <= 7; stage = stage + 1) begin
        dual_in_q[stage] <= {SLOTS{1'b0}};
      end
      dual_vld_q <= {SLOTS{1'b0}};
    end else begin
      dual_base_q  <= dual_base_next;
      dual_act_q   <= dual_act_now && ((dual_base_next + $signed(LAST_SLOT)) >= 0);
      dual_in_s1   <= dual_in_s0;
      dual_in_q[2] <= dual_in_s1;
      for (stage = 3; stage <= 7; stage = stage + 1) begin
        dual_in_q[stage] <= dual_in_q[stage-1];
      end
      for (c = 0; c < SLOTS; c = c + 1) begin
        if (dual_in_s0[c]) begin
          dual_vld_q[c] <= csr_sb[ZR_SB_VLD];
        end
      end
    end
  end

  // take the new settings with the scmt beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dual_dc_en_q <= ZR_RST_DC_EN[0];
      for (lane = 0; lane < ADC_LANES; lane = lane + 1) begin
        dual_gain_q[lane] <= ZR_RST_GAIN[ZR_GAIN_W-1:0];
        dual_mu_q[lane]   <= {ZR_SKEW_W{1'b0}};
      end
      dual_gs_en_q <= ZR_RST_GS_EN[0];
    end else if (dual_scmt_s0) begin
      dual_dc_en_q <= csr_dc_en;
      for (lane = 0; lane < ADC_LANES; lane = lane + 1) begin
        dual_gain_q[lane] <= dual_gain_new[lane];
      end
      dual_mu_q[0] <= csr_skew_x[ZR_SKEW_W-1] ? -csr_skew_x : {ZR_SKEW_W{1'b0}};
      dual_mu_q[1] <= csr_skew_x[ZR_SKEW_W-1] ? {ZR_SKEW_W{1'b0}} : csr_skew_x;
      dual_mu_q[2] <= csr_skew_y[ZR_SKEW_W-1] ? -csr_skew_y : {ZR_SKEW_W{1'b0}};
      dual_mu_q[3] <= csr_skew_y[ZR_SKEW_W-1] ? {ZR_SKEW_W{1'b0}} : csr_skew_y;
      dual_gs_en_q <= csr_gs_en;
    end
  end

  // per-lane stages: DC subtraction, gain and skew filter
  wire [SLOT_BUS_W-1:0] dual_k_s7[0:ADC_LANES-1];

  genvar k;
  genvar slot;
  generate
    for (k = 0; k < ADC_LANES; k = k + 1) begin : g_lane
      reg signed [ZR_SMP_W-1:0] x_s1[0:SLOTS-1];
      reg signed [ZR_SMP_W-1:0] y_s2[0:SLOTS-1];
      reg signed [GAIN_PROD_W-1:0] gprod_s3[0:SLOTS-1];
      reg signed [ZR_SMP_W-1:0] g_s4[0:SLOTS-1];
      reg signed [SKEW_PROD_W-1:0] kprod_s6[FIRST:LAST][0:TAPS-1];
      reg signed [ZR_SMP_W-1:0] k_s7[FIRST:LAST];
      wire [TAPS*COEF_W-1:0] coef;
      wire signed [ZR_SMP_W-1:0] est = dual_est_s1[ZR_SMP_W*k+:ZR_SMP_W];

      zr_fe_skew_table u_table (
          .table_mu  (dual_mu_q[k]),
          .table_coef(coef)
      );

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        wire signed [DIFF_W-1:0] diff = x_s1[slot] - est;
        reg signed [ZR_SMP_W-1:0] y_next;
        // The bits below the rounding point are dropped
        /* verilator lint_off UNUSEDSIGNAL */
        reg signed [GAIN_PROD_W-1:0] gprod_half;
        /* verilator lint_on UNUSEDSIGNAL */
        reg signed [ZR_SMP_W-1:0] g_next;

        wire signed [ZR_ADC_W-1:0] adc = dual_adc[k][ZR_ADC_W*dual_pos_s0[slot]+:ZR_ADC_W];

        // convert the sample of the slot
        always @(posedge clk) begin
          if (dual_in_s0[slot]) begin
            x_s1[slot] <= {
              {(ZR_SMP_W - ZR_ADC_W - ADC_SCALE_SHIFT) {adc[ZR_ADC_W-1]}},
              adc,
              {ADC_SCALE_SHIFT{1'b0}}
            };
          end
        end

        // subtract the estimate of the slot's beat
        always @* begin
          if (!dual_dc_en_q) begin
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
          if (dual_in_s1[slot]) begin
            y_s2[slot] <= y_next;
          end
        end

        // apply the new gain
        always @(posedge clk) begin
          gprod_s3[slot] <= y_s2[slot] * $signed({1'b0, dual_gain_q[k]});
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
          g_s4[slot] <= dual_vld_q[slot] ? g_next : {ZR_SMP_W{1'b0}};
        end
      end

      for (slot = FIRST; slot <= LAST; slot = slot + 1) begin : g_skew
        reg signed [SKEW_SUM_W-1:0] sum;
        reg signed [ZR_SMP_W-1:0] k_next;
        integer t;

        // filter with the new skew
        always @(posedge clk) begin
          for (t = 0; t < TAPS; t = t + 1) begin
            kprod_s6[slot][t] <= $signed(coef[COEF_W*t+:COEF_W]) * g_s4[slot+1-t];
          end
        end

        always @* begin
          sum = $signed({{(SKEW_SUM_W - COEF_FRAC) {1'b0}}, 1'b1, {(COEF_FRAC - 1) {1'b0}}});
          for (t = 0; t < TAPS; t = t + 1) begin
            sum = sum + {{(SKEW_SUM_W - SKEW_PROD_W) {kprod_s6[slot][t][SKEW_PROD_W-1]}},
                         kprod_s6[slot][t]};
          end
          if ($signed(
                  sum[SKEW_SUM_W-1:COEF_FRAC]
              ) > $signed(
                  SMP_MAX[SKEW_SUM_W-COEF_FRAC-1:0]
              )) begin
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

        assign dual_k_s7[k][ZR_SMP_W*slot+:ZR_SMP_W] = k_s7[slot];
      end

      assign dual_k_s7[k][ZR_SMP_W*FIRST-1:0] = {(ZR_SMP_W * FIRST) {1'b0}};
      assign dual_k_s7[k][SLOT_BUS_W-1:ZR_SMP_W*(LAST+1)] = {HIGH_W{1'b0}};
    end
  endgenerate

  // Gram-Schmidt with the coefficients of the slot's beat
  wire [SLOT_BUS_W-1:0] dual_out[0:ADC_LANES-1];

  genvar pol;
  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
      wire [ZR_GAIN_W-1:0] gi = (pol == 0) ? dual_gi_x_s7 : dual_gi_y_s7;
      wire [ZR_GAIN_W-1:0] gq = (pol == 0) ? dual_gq_x_s7 : dual_gq_y_s7;
      wire signed [CROSS_W-1:0] cross_term = (pol == 0) ? dual_cross_x_s7 : dual_cross_y_s7;

      for (slot = FIRST; slot <= LAST; slot = slot + 1) begin : g_slot
        wire signed [ZR_SMP_W-1:0] a = dual_k_s7[2*pol][ZR_SMP_W*slot+:ZR_SMP_W];
        wire signed [ZR_SMP_W-1:0] b = dual_k_s7[2*pol+1][ZR_SMP_W*slot+:ZR_SMP_W];
        reg signed [PI_W-1:0] pi_s8;
        reg signed [PI_W-1:0] pqb_s8;
        reg signed [PA_W-1:0] pqa_s8;
        reg signed [ZR_SMP_W-1:0] a_s8;
        reg signed [ZR_SMP_W-1:0] b_s8;
        reg signed [ZR_SMP_W-1:0] i_s9;
        reg signed [ZR_SMP_W-1:0] q_s9;
        // The bits below the rounding point are dropped
        /* verilator lint_off UNUSEDSIGNAL */
        reg signed [PI_W-1:0] pi_half;
        reg signed [PQ_W-1:0] pq_half;
        /* verilator lint_on UNUSEDSIGNAL */
        reg signed [ZR_SMP_W-1:0] i_next;
        reg signed [ZR_SMP_W-1:0] q_next;

        // multiply when the slot's beat passes
        always @(posedge clk) begin
          if (dual_in_q[7][slot]) begin
            pi_s8  <= $signed({1'b0, gi}) * a;
            pqb_s8 <= $signed({1'b0, gq}) * b;
            pqa_s8 <= cross_term * a;
          end
          a_s8 <= a;
          b_s8 <= b;
        end

        // round, saturate and select
        always @* begin
          pi_half = pi_s8 + $signed({{(PI_W - COEF_FRAC) {1'b0}}, 1'b1, {(COEF_FRAC - 1) {1'b0}}});
          if ($signed(pi_half[PI_W-1:COEF_FRAC]) > $signed(SMP_MAX[PI_W-COEF_FRAC-1:0])) begin
            i_next = SMP_MAX[ZR_SMP_W-1:0];
          end else if ($signed(
                  pi_half[PI_W-1:COEF_FRAC]
              ) < $signed(
                  SMP_MIN[PI_W-COEF_FRAC-1:0]
              )) begin
            i_next = SMP_MIN[ZR_SMP_W-1:0];
          end else begin
            i_next = pi_half[COEF_FRAC+:ZR_SMP_W];
          end
          pq_half = {{(PQ_W - PI_W) {pqb_s8[PI_W-1]}}, pqb_s8}
              - {{(PQ_W - PA_W) {pqa_s8[PA_W-1]}}, pqa_s8}
              + $signed({{(PQ_W - COEF_FRAC) {1'b0}}, 1'b1, {(COEF_FRAC - 1) {1'b0}}});
          if ($signed(pq_half[PQ_W-1:COEF_FRAC]) > $signed(SMP_MAX[PQ_W-COEF_FRAC-1:0])) begin
            q_next = SMP_MAX[ZR_SMP_W-1:0];
          end else if ($signed(
                  pq_half[PQ_W-1:COEF_FRAC]
              ) < $signed(
                  SMP_MIN[PQ_W-COEF_FRAC-1:0]
              )) begin
            q_next = SMP_MIN[ZR_SMP_W-1:0];
          end else begin
            q_next = pq_half[COEF_FRAC+:ZR_SMP_W];
          end
        end

        always @(posedge clk) begin
          i_s9 <= dual_gs_en_q ? i_next : a_s8;
          q_s9 <= dual_gs_en_q ? q_next : b_s8;
        end

        assign dual_out[2*pol][ZR_SMP_W*slot+:ZR_SMP_W]   = i_s9;
        assign dual_out[2*pol+1][ZR_SMP_W*slot+:ZR_SMP_W] = q_s9;
      end

      assign dual_out[2*pol][ZR_SMP_W*FIRST-1:0] = {(ZR_SMP_W * FIRST) {1'b0}};
      assign dual_out[2*pol+1][ZR_SMP_W*FIRST-1:0] = {(ZR_SMP_W * FIRST) {1'b0}};
      assign dual_out[2*pol][SLOT_BUS_W-1:ZR_SMP_W*(LAST+1)] = {HIGH_W{1'b0}};
      assign dual_out[2*pol+1][SLOT_BUS_W-1:ZR_SMP_W*(LAST+1)] = {
        (ZR_SMP_W * (SLOTS - 1 - LAST)) {1'b0}
      };
    end
  endgenerate

  assign fe_dual_xi = dual_out[0];
  assign fe_dual_xq = dual_out[1];
  assign fe_dual_yi = dual_out[2];
  assign fe_dual_yq = dual_out[3];

endmodule
