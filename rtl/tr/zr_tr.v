// Timing recovery

module zr_tr (
    clk,
    rst_n,
    fe_xi,
    fe_xq,
    fe_yi,
    fe_yq,
    fe_sb,
    csr_tr_en,
    csr_tr_kp,
    csr_tr_ki,
    csr_tr_dly,
    csr_tr_ivl,
    tr_xi,
    tr_xq,
    tr_yi,
    tr_yq,
    tr_sb,
    tr_sat,
    tr_fine,
    syn_phase,
    syn_stb
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer SMP_BUS_W = ZR_SMPS * ZR_SMP_W;
  localparam integer ADC_LANES = 4;
  localparam integer LANES_BUS_W = ADC_LANES * SMP_BUS_W;
  localparam integer COEF_BUS_W = 4 * 18;
  localparam integer MU_W = 16;
  localparam integer ERR_W = 32;
  localparam integer SB_STAGES = 8;
  localparam integer OUT_STAGE = 6;
  localparam integer FINE_STAGES = 9;

  input wire clk;
  input wire rst_n;
  input wire [SMP_BUS_W-1:0] fe_xi;
  input wire [SMP_BUS_W-1:0] fe_xq;
  input wire [SMP_BUS_W-1:0] fe_yi;
  input wire [SMP_BUS_W-1:0] fe_yq;
  input wire [ZR_SB_W-1:0] fe_sb;
  input wire csr_tr_en;
  input wire [ZR_TR_KP_W-1:0] csr_tr_kp;
  input wire [ZR_TR_KI_W-1:0] csr_tr_ki;
  input wire [ZR_TR_DLY_W-1:0] csr_tr_dly;
  input wire [ZR_TR_IVL_W-1:0] csr_tr_ivl;
  output wire [SMP_BUS_W-1:0] tr_xi;
  output wire [SMP_BUS_W-1:0] tr_xq;
  output wire [SMP_BUS_W-1:0] tr_yi;
  output wire [SMP_BUS_W-1:0] tr_yq;
  output wire [ZR_SB_W-1:0] tr_sb;
  output wire tr_sat;
  output wire [MU_W-1:0] tr_fine;
  output wire [ZR_SYN_W-1:0] syn_phase;
  output wire syn_stb;

  reg [ZR_SB_W-1:0] tr_sb_q[1:SB_STAGES];
  reg [LANES_BUS_W-1:0] tr_out_q[5:OUT_STAGE];
  reg [MU_W-1:0] tr_mu_q[1:FINE_STAGES];
  reg tr_sat_q[1:FINE_STAGES];

  wire [SMP_BUS_W-1:0] tr_y_xi_s4;
  wire [SMP_BUS_W-1:0] tr_y_xq_s4;
  wire [SMP_BUS_W-1:0] tr_y_yi_s4;
  wire [SMP_BUS_W-1:0] tr_y_yq_s4;
  wire [COEF_BUS_W-1:0] tr_coef_s2;
  wire [ERR_W-1:0] tr_err_s8;
  wire [MU_W-1:0] tr_mu_c1;
  wire tr_sat_c1;

  integer stage;

  // delay the sideband
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= SB_STAGES; stage = stage + 1) begin
        tr_sb_q[stage] <= {ZR_SB_W{1'b0}};
      end
    end else begin
      tr_sb_q[1] <= fe_sb;
      for (stage = 2; stage <= SB_STAGES; stage = stage + 1) begin
        tr_sb_q[stage] <= tr_sb_q[stage-1];
      end
    end
  end

  // interpolate
  zr_tr_farrow u_farrow_xi (
      .clk        (clk),
      .rst_n      (rst_n),
      .farrow_in  (fe_xi),
      .vld_in     (fe_sb[ZR_SB_VLD]),
      .coef_s2    (tr_coef_s2),
      .farrow_y_s4(tr_y_xi_s4)
  );

  zr_tr_farrow u_farrow_xq (
      .clk        (clk),
      .rst_n      (rst_n),
      .farrow_in  (fe_xq),
      .vld_in     (fe_sb[ZR_SB_VLD]),
      .coef_s2    (tr_coef_s2),
      .farrow_y_s4(tr_y_xq_s4)
  );

  zr_tr_farrow u_farrow_yi (
      .clk        (clk),
      .rst_n      (rst_n),
      .farrow_in  (fe_yi),
      .vld_in     (fe_sb[ZR_SB_VLD]),
      .coef_s2    (tr_coef_s2),
      .farrow_y_s4(tr_y_yi_s4)
  );

  zr_tr_farrow u_farrow_yq (
      .clk        (clk),
      .rst_n      (rst_n),
      .farrow_in  (fe_yq),
      .vld_in     (fe_sb[ZR_SB_VLD]),
      .coef_s2    (tr_coef_s2),
      .farrow_y_s4(tr_y_yq_s4)
  );

  // detect the timing error
  zr_tr_ted u_ted (
      .clk       (clk),
      .rst_n     (rst_n),
      .ted_xi_s4 (tr_y_xi_s4),
      .ted_xq_s4 (tr_y_xq_s4),
      .ted_yi_s4 (tr_y_yi_s4),
      .ted_yq_s4 (tr_y_yq_s4),
      .vld_s4    (tr_sb_q[4][ZR_SB_VLD]),
      .ted_err_s8(tr_err_s8)
  );

  // close the loop
  zr_tr_loop u_loop (
      .clk        (clk),
      .rst_n      (rst_n),
      .loop_err_s8(tr_err_s8),
      .loop_sb_s8 (tr_sb_q[8]),
      .csr_tr_en  (csr_tr_en),
      .csr_tr_kp  (csr_tr_kp),
      .csr_tr_ki  (csr_tr_ki),
      .csr_tr_dly (csr_tr_dly),
      .csr_tr_ivl (csr_tr_ivl),
      .loop_mu_c1 (tr_mu_c1),
      .loop_sat_c1(tr_sat_c1),
      .syn_phase  (syn_phase),
      .syn_stb    (syn_stb)
  );

  // compute the weights
  zr_tr_coef u_coef (
      .clk       (clk),
      .rst_n     (rst_n),
      .coef_mu_c1(tr_mu_c1),
      .coef_c6   (tr_coef_s2)
  );

  // delay the samples to the output
  always @(posedge clk) begin
    tr_out_q[5] <= {tr_y_yq_s4, tr_y_yi_s4, tr_y_xq_s4, tr_y_xi_s4};
    tr_out_q[6] <= tr_out_q[5];
  end

  // align the fine phase with its beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= FINE_STAGES; stage = stage + 1) begin
        tr_mu_q[stage]  <= {MU_W{1'b0}};
        tr_sat_q[stage] <= 1'b0;
      end
    end else begin
      tr_mu_q[1]  <= tr_mu_c1;
      tr_sat_q[1] <= tr_sat_c1;
      for (stage = 2; stage <= FINE_STAGES; stage = stage + 1) begin
        tr_mu_q[stage]  <= tr_mu_q[stage-1];
        tr_sat_q[stage] <= tr_sat_q[stage-1];
      end
      tr_sat_q[FINE_STAGES] <= tr_sat_q[FINE_STAGES-1] && tr_sb_q[OUT_STAGE-1][ZR_SB_VLD];
    end
  end

  assign tr_xi   = tr_out_q[OUT_STAGE][0*SMP_BUS_W+:SMP_BUS_W];
  assign tr_xq   = tr_out_q[OUT_STAGE][1*SMP_BUS_W+:SMP_BUS_W];
  assign tr_yi   = tr_out_q[OUT_STAGE][2*SMP_BUS_W+:SMP_BUS_W];
  assign tr_yq   = tr_out_q[OUT_STAGE][3*SMP_BUS_W+:SMP_BUS_W];
  assign tr_sb   = tr_sb_q[OUT_STAGE];
  assign tr_fine = tr_mu_q[FINE_STAGES];
  assign tr_sat  = tr_sat_q[FINE_STAGES];

endmodule
