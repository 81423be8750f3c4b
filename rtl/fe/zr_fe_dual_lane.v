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
  localparam integer COEF_W = 16;
  localparam integer TAPS = 4;
  localparam integer FIRST = 2;
  localparam integer LAST = SLOTS - 2;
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

  wire [SLOT_BUS_W-1:0] lane_g_s4;

  // Pick the sample of each slot here, so that the slot takes it straight
  // into its register.
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [POS_W-1:0] pos_s0 = lane_pos_s0[POS_W*slot+:POS_W];
      wire [ZR_ADC_W-1:0] adc_s0 = lane_adc[ZR_ADC_W*pos_s0+:ZR_ADC_W];

      // convert, remove DC and apply the gain
      zr_fe_dual_smp u_smp (
          .clk       (clk),
          .smp_adc_s0(adc_s0),
          .smp_in_s0 (lane_in_s0[slot]),
          .smp_in_s1 (lane_in_s1[slot]),
          .smp_vld   (lane_vld[slot]),
          .smp_dc_en (lane_dc_en),
          .smp_gain  (lane_gain),
          .smp_est_s1(lane_est_s1),
          .smp_g_s4  (lane_g_s4[ZR_SMP_W*slot+:ZR_SMP_W])
      );
    end

    // filter slots 2 to 30 with their neighbours, sample n + 1 first
    for (slot = FIRST; slot <= LAST; slot = slot + 1) begin : g_skew
      wire [TAPS*ZR_SMP_W-1:0] window;
      genvar t;
      for (t = 0; t < TAPS; t = t + 1) begin : g_tap
        assign window[ZR_SMP_W*t+:ZR_SMP_W] = lane_g_s4[ZR_SMP_W*(slot+1-t)+:ZR_SMP_W];
      end

      zr_fe_dual_tap u_tap (
          .clk      (clk),
          .tap_in_s1(lane_in_s1[slot]),
          .tap_coef (lane_coef),
          .tap_g_s4 (window),
          .tap_k_s7 (lane_k_s7[ZR_SMP_W*slot+:ZR_SMP_W])
      );
    end
  endgenerate

  assign lane_k_s7[ZR_SMP_W*FIRST-1:0] = {(ZR_SMP_W * FIRST) {1'b0}};
  assign lane_k_s7[SLOT_BUS_W-1:ZR_SMP_W*(LAST+1)] = {HIGH_W{1'b0}};

endmodule
