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
  localparam integer GROUP = 8;
  localparam integer GROUPS = (ZR_SMPS + GROUP - 1) / GROUP;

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

  // Orthogonalize and normalize the samples in groups. The group keeps the
  // fanout of the coefficient registers to a few groups, each of which
  // buffers its own multipliers in synthesis.
  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_scale
      localparam integer FIRST = GROUP * g;
      localparam integer COUNT = (ZR_SMPS - FIRST < GROUP) ? ZR_SMPS - FIRST : GROUP;

      zr_fe_gs_scale #(
          .SMPS(COUNT)
      ) u_scale (
          .clk         (clk),
          .scale_a_s7  (smp_a_s7[ZR_SMP_W*FIRST+:ZR_SMP_W*COUNT]),
          .scale_b_s7  (smp_b_s7[ZR_SMP_W*FIRST+:ZR_SMP_W*COUNT]),
          .scale_sel_s7(smp_sel_s7[FIRST+:COUNT]),
          .scale_gi    (smp_gi),
          .scale_gq    (smp_gq),
          .scale_cross (smp_cross),
          .scale_i_s9  (smp_i_s9[ZR_SMP_W*FIRST+:ZR_SMP_W*COUNT]),
          .scale_q_s9  (smp_q_s9[ZR_SMP_W*FIRST+:ZR_SMP_W*COUNT]),
          .scale_yi_s9 (smp_yi_s9[ZR_SMP_W*FIRST+:ZR_SMP_W*COUNT]),
          .scale_yq_s9 (smp_yq_s9[ZR_SMP_W*FIRST+:ZR_SMP_W*COUNT])
      );
    end
  endgenerate

endmodule
