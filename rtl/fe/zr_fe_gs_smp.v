// Front-end Gram-Schmidt sample path, one polarization

module zr_fe_gs_smp (
    clk,
    smp_a_s7,
    smp_b_s7,
    smp_sel_s7,
    smp_gi,
    smp_gq,
    smp_cross,
    smp_i_s9,
    smp_q_s9,
    smp_yi_s9,
    smp_yq_s9
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer SMP_BUS_W = ZR_SMPS * ZR_SMP_W;
  localparam integer CROSS_W = 18;

  input wire clk;
  input wire [SMP_BUS_W-1:0] smp_a_s7;
  input wire [SMP_BUS_W-1:0] smp_b_s7;
  input wire [ZR_SMPS-1:0] smp_sel_s7;
  input wire [ZR_GAIN_W-1:0] smp_gi;
  input wire [ZR_GAIN_W-1:0] smp_gq;
  input wire [CROSS_W-1:0] smp_cross;
  output wire [SMP_BUS_W-1:0] smp_i_s9;
  output wire [SMP_BUS_W-1:0] smp_q_s9;
  output wire [SMP_BUS_W-1:0] smp_yi_s9;
  output wire [SMP_BUS_W-1:0] smp_yq_s9;

  // orthogonalize and normalize each sample
  genvar k;
  generate
    for (k = 0; k < ZR_SMPS; k = k + 1) begin : g_scale
      zr_fe_gs_scale u_scale (
          .clk         (clk),
          .scale_a_s7  (smp_a_s7[ZR_SMP_W*k+:ZR_SMP_W]),
          .scale_b_s7  (smp_b_s7[ZR_SMP_W*k+:ZR_SMP_W]),
          .scale_sel_s7(smp_sel_s7[k]),
          .scale_gi    (smp_gi),
          .scale_gq    (smp_gq),
          .scale_cross (smp_cross),
          .scale_i_s9  (smp_i_s9[ZR_SMP_W*k+:ZR_SMP_W]),
          .scale_q_s9  (smp_q_s9[ZR_SMP_W*k+:ZR_SMP_W]),
          .scale_yi_s9 (smp_yi_s9[ZR_SMP_W*k+:ZR_SMP_W]),
          .scale_yq_s9 (smp_yq_s9[ZR_SMP_W*k+:ZR_SMP_W])
      );
    end
  endgenerate

endmodule
