// Slot flag reset miter of zr_fe_dual

module zr_fe_dual_miter_fv (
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
    dual_cross_y_s7
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer SLOTS = ZR_DUAL_SLOTS;
  localparam integer LANES = 4;
  localparam integer ADC_BUS_W = ZR_SMPS * ZR_ADC_W;
  localparam integer BUS_W = SLOTS * ZR_SMP_W;
  localparam integer CROSS_W = 18;

  input logic clk;
  input logic rst_n;
  input logic [ADC_BUS_W-1:0] adc_xi;
  input logic [ADC_BUS_W-1:0] adc_xq;
  input logic [ADC_BUS_W-1:0] adc_yi;
  input logic [ADC_BUS_W-1:0] adc_yq;
  input logic [ZR_SB_W-1:0] csr_sb;
  input logic csr_dc_en;
  input logic [ZR_GAIN_W-1:0] csr_gain_xi;
  input logic [ZR_GAIN_W-1:0] csr_gain_xq;
  input logic [ZR_GAIN_W-1:0] csr_gain_yi;
  input logic [ZR_GAIN_W-1:0] csr_gain_yq;
  input logic [ZR_SKEW_W-1:0] csr_skew_x;
  input logic [ZR_SKEW_W-1:0] csr_skew_y;
  input logic csr_gs_en;
  input logic [LANES*ZR_SMP_W-1:0] dual_est_s1;
  input logic [ZR_GAIN_W-1:0] dual_gi_x_s7;
  input logic [ZR_GAIN_W-1:0] dual_gq_x_s7;
  input logic [CROSS_W-1:0] dual_cross_x_s7;
  input logic [ZR_GAIN_W-1:0] dual_gi_y_s7;
  input logic [ZR_GAIN_W-1:0] dual_gq_y_s7;
  input logic [CROSS_W-1:0] dual_cross_y_s7;

  // The outputs come from the cut tiles, so the proof compares what they take.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BUS_W-1:0] product_f[LANES];
  logic [BUS_W-1:0] mutant_f [LANES];
  /* verilator lint_on UNUSEDSIGNAL */

  // product and mutant on the same inputs and reset
  zr_fe_dual u_product (
      .clk            (clk),
      .rst_n          (rst_n),
      .adc_xi         (adc_xi),
      .adc_xq         (adc_xq),
      .adc_yi         (adc_yi),
      .adc_yq         (adc_yq),
      .csr_sb         (csr_sb),
      .csr_dc_en      (csr_dc_en),
      .csr_gain_xi    (csr_gain_xi),
      .csr_gain_xq    (csr_gain_xq),
      .csr_gain_yi    (csr_gain_yi),
      .csr_gain_yq    (csr_gain_yq),
      .csr_skew_x     (csr_skew_x),
      .csr_skew_y     (csr_skew_y),
      .csr_gs_en      (csr_gs_en),
      .dual_est_s1    (dual_est_s1),
      .dual_gi_x_s7   (dual_gi_x_s7),
      .dual_gq_x_s7   (dual_gq_x_s7),
      .dual_cross_x_s7(dual_cross_x_s7),
      .dual_gi_y_s7   (dual_gi_y_s7),
      .dual_gq_y_s7   (dual_gq_y_s7),
      .dual_cross_y_s7(dual_cross_y_s7),
      .fe_dual_xi     (product_f[0]),
      .fe_dual_xq     (product_f[1]),
      .fe_dual_yi     (product_f[2]),
      .fe_dual_yq     (product_f[3])
  );

  zr_fe_dual_mutant u_mutant (
      .clk            (clk),
      .rst_n          (rst_n),
      .adc_xi         (adc_xi),
      .adc_xq         (adc_xq),
      .adc_yi         (adc_yi),
      .adc_yq         (adc_yq),
      .csr_sb         (csr_sb),
      .csr_dc_en      (csr_dc_en),
      .csr_gain_xi    (csr_gain_xi),
      .csr_gain_xq    (csr_gain_xq),
      .csr_gain_yi    (csr_gain_yi),
      .csr_gain_yq    (csr_gain_yq),
      .csr_skew_x     (csr_skew_x),
      .csr_skew_y     (csr_skew_y),
      .csr_gs_en      (csr_gs_en),
      .dual_est_s1    (dual_est_s1),
      .dual_gi_x_s7   (dual_gi_x_s7),
      .dual_gq_x_s7   (dual_gq_x_s7),
      .dual_cross_x_s7(dual_cross_x_s7),
      .dual_gi_y_s7   (dual_gi_y_s7),
      .dual_gq_y_s7   (dual_gq_y_s7),
      .dual_cross_y_s7(dual_cross_y_s7),
      .fe_dual_xi     (mutant_f[0]),
      .fe_dual_xq     (mutant_f[1]),
      .fe_dual_yi     (mutant_f[2]),
      .fe_dual_yq     (mutant_f[3])
  );

  wire [SLOTS*8-1:0] in_q = u_product.dual_in_q;

  // start in reset
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  // The checker of zr_fe asserts that no scmt beat meets the slots of the
  // previous commit.
  always_comb begin
    if (first) begin
      assume (!rst_n);
    end
`ifndef ZR_FV_OPEN
    if (csr_sb[ZR_SB_SCMT]) begin
      assume (!u_product.u_track.dual_act_q);
    end
`endif
  end

  // Equal delays give equal skew coefficients. The tables are cut, and this
  // is all the proof knows of them.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_table
    always_comb begin
      if (u_product.dual_mu_new[lane] == u_mutant.dual_mu_new[lane]) begin
        assume (u_product.dual_coef_new[lane] == u_mutant.dual_coef_new[lane]);
      end
    end
  end

  // slots written since reset, and the stages they have passed
  logic [SLOTS-1:0] seen;
  logic [SLOTS-1:0] seen_s1;
  logic [SLOTS-1:0] seen_s2;
  logic [SLOTS-1:0] seen_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen    <= '0;
      seen_s1 <= '0;
      seen_s2 <= '0;
      seen_s3 <= '0;
    end else begin
      seen    <= seen | u_product.dual_in_s0;
      seen_s1 <= seen_s1 | in_q[SLOTS-1:0];
      seen_s2 <= seen_s1;
      seen_s3 <= seen_s2;
    end
  end

  // equal tracking and settings, flags that differ only before a slot is written
  always_comb begin
    assert (u_product.u_track.dual_act_q == u_mutant.u_track.dual_act_q);
    assert (u_product.u_track.dual_base_q == u_mutant.u_track.dual_base_q);
    assert (u_product.dual_in_q == u_mutant.dual_in_q);
    assert (u_product.dual_gs_en_q == u_mutant.dual_gs_en_q);
    for (int lane = 0; lane < LANES; lane++) begin
      assert (u_product.dual_coef_q[lane] == u_mutant.dual_coef_q[lane]);
    end
  end

  for (genvar c = 0; c < SLOTS; c++) begin : g_flag
    always_comb begin
      if (seen_s1[c]) begin
        assert (seen[c]);
      end
      if (seen_s2[c]) begin
        assert (seen_s1[c]);
      end
      if (seen_s3[c]) begin
        assert (seen_s2[c]);
      end
      if (seen[c]) begin
        assert (u_product.dual_vld_q[c] == u_mutant.dual_vld_q[c]);
      end else begin
        assert (!u_product.dual_vld_q[c] && u_mutant.dual_vld_q[c]);
      end
    end
  end

  // One lane per run. The gain products are cut, and each is taken equal in
  // both designs when both multiplied equal operands.
  localparam integer LANE = `ZR_FV_LANE;

  for (genvar s = 0; s < SLOTS; s++) begin : g_smp
    logic same = 1'b0;

    always_ff @(posedge clk) begin
      same <= u_product.g_lane[LANE].u_lane.g_slot[s].u_smp.y_s2 ==
          u_mutant.g_lane[LANE].u_lane.g_slot[s].u_smp.y_s2 &&
          u_product.g_lane[LANE].u_lane.g_slot[s].u_smp.gain_s1 ==
          u_mutant.g_lane[LANE].u_lane.g_slot[s].u_smp.gain_s1;
    end

    always_comb begin
      if (same) begin
        assume (u_product.g_lane[LANE].u_lane.g_slot[s].u_smp.gprod_s3 ==
            u_mutant.g_lane[LANE].u_lane.g_slot[s].u_smp.gprod_s3);
      end
    end

    // sample stages equal once the slot has passed them
    always_comb begin
      if (seen[s]) begin
        assert (u_product.g_lane[LANE].u_lane.g_slot[s].u_smp.x_s1 ==
            u_mutant.g_lane[LANE].u_lane.g_slot[s].u_smp.x_s1);
        assert (u_product.g_lane[LANE].u_lane.g_slot[s].u_smp.gain_s1 ==
            u_mutant.g_lane[LANE].u_lane.g_slot[s].u_smp.gain_s1);
        assert (u_product.g_lane[LANE].u_lane.g_slot[s].u_smp.dc_en_s1 ==
            u_mutant.g_lane[LANE].u_lane.g_slot[s].u_smp.dc_en_s1);
      end
      if (seen_s1[s]) begin
        assert (u_product.g_lane[LANE].u_lane.g_slot[s].u_smp.y_s2 ==
            u_mutant.g_lane[LANE].u_lane.g_slot[s].u_smp.y_s2);
      end
      if (seen_s2[s]) begin
        assert (u_product.g_lane[LANE].u_lane.g_slot[s].u_smp.gprod_s3 ==
            u_mutant.g_lane[LANE].u_lane.g_slot[s].u_smp.gprod_s3);
      end
      if (seen_s3[s]) begin
        assert (u_product.g_lane[LANE].u_lane.g_slot[s].u_smp.g_s4 ==
            u_mutant.g_lane[LANE].u_lane.g_slot[s].u_smp.g_s4);
      end
    end
  end

  // The skew filter of a slot reads its window two cycles before the
  // Gram-Schmidt stage takes its output at stage 7, so the window must be
  // equal at stage 5.
  for (genvar s = 2; s <= SLOTS - 2; s++) begin : g_tap
    always_comb begin
      if (in_q[SLOTS*4+s]) begin
        assert (u_product.g_lane[LANE].u_lane.g_skew[s].window ==
            u_mutant.g_lane[LANE].u_lane.g_skew[s].window);
      end
    end
  end

endmodule
