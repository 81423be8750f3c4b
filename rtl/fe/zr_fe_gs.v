// Front-end Gram-Schmidt stage, one polarization

module zr_fe_gs (
    clk,
    rst_n,
    gs_a_s7,
    gs_b_s7,
    gs_sel_s7,
    gs_vld_s12,
    gs_clr_s12,
    gs_done_s12,
    gs_done_s13,
    gs_shift_s12,
    gs_target_s13,
    gs_upd_s14,
    gs_i_s9,
    gs_q_s9,
    gs_gi_s7,
    gs_gq_s7,
    gs_cross_s7
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer SMP_BUS_W = ZR_SMPS * ZR_SMP_W;
  localparam integer CROSS_W = 18;
  localparam integer ACC_W = 48;
  localparam integer SHIFT_W = 5;

  input wire clk;
  input wire rst_n;
  input wire [SMP_BUS_W-1:0] gs_a_s7;
  input wire [SMP_BUS_W-1:0] gs_b_s7;
  input wire [ZR_SMPS-1:0] gs_sel_s7;
  input wire gs_vld_s12;
  input wire gs_clr_s12;
  input wire gs_done_s12;
  input wire gs_done_s13;
  input wire [SHIFT_W-1:0] gs_shift_s12;
  input wire [ACC_W-1:0] gs_target_s13;
  input wire gs_upd_s14;
  output wire [SMP_BUS_W-1:0] gs_i_s9;
  output wire [SMP_BUS_W-1:0] gs_q_s9;
  output wire [ZR_GAIN_W-1:0] gs_gi_s7;
  output wire [ZR_GAIN_W-1:0] gs_gq_s7;
  output wire [CROSS_W-1:0] gs_cross_s7;

  wire [SMP_BUS_W-1:0] gs_yi_s9;
  wire [SMP_BUS_W-1:0] gs_yq_s9;
  wire [ZR_GAIN_W-1:0] gs_gi;
  wire [ZR_GAIN_W-1:0] gs_gq;
  wire [  CROSS_W-1:0] gs_cross;

  // orthogonalize and normalize the samples
  zr_fe_gs_smp u_smp (
      .clk       (clk),
      .smp_a_s7  (gs_a_s7),
      .smp_b_s7  (gs_b_s7),
      .smp_sel_s7(gs_sel_s7),
      .smp_gi    (gs_gi),
      .smp_gq    (gs_gq),
      .smp_cross (gs_cross),
      .smp_i_s9  (gs_i_s9),
      .smp_q_s9  (gs_q_s9),
      .smp_yi_s9 (gs_yi_s9),
      .smp_yq_s9 (gs_yq_s9)
  );

  // sum the blocks and step the coefficients
  zr_fe_gs_acc u_acc (
      .clk           (clk),
      .rst_n         (rst_n),
      .acc_yi_s9     (gs_yi_s9),
      .acc_yq_s9     (gs_yq_s9),
      .acc_vld_s12   (gs_vld_s12),
      .acc_clr_s12   (gs_clr_s12),
      .acc_done_s12  (gs_done_s12),
      .acc_done_s13  (gs_done_s13),
      .acc_shift_s12 (gs_shift_s12),
      .acc_target_s13(gs_target_s13),
      .acc_upd_s14   (gs_upd_s14),
      .acc_gi        (gs_gi),
      .acc_gq        (gs_gq),
      .acc_cross     (gs_cross),
      .acc_dual_gi   (gs_gi_s7),
      .acc_dual_gq   (gs_gq_s7),
      .acc_dual_cross(gs_cross_s7)
  );

endmodule
