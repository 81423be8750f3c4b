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
    csr_tr_gkp,
    csr_tr_gki,
    mon_tim_lock,
    tr_xi,
    tr_xq,
    tr_yi,
    tr_yq,
    tr_sb,
    tr_sat,
    tr_fine,
    syn_phase,
    syn_stb,
    fe_dual_xi,
    fe_dual_xq,
    fe_dual_yi,
    fe_dual_yq,
    tr_dual_xi,
    tr_dual_xq,
    tr_dual_yi,
    tr_dual_yq
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"
  `include "zr_farrow.vh"

  localparam integer SMP_BUS_W = ZR_SMPS * ZR_SMP_W;
  localparam integer ADC_LANES = 4;
  localparam integer LANES_BUS_W = ADC_LANES * SMP_BUS_W;
  localparam integer MU_W = 16;
  localparam integer ERR_W = 32;
  localparam integer SB_STAGES = 8;
  localparam integer OUT_STAGE = 6;
  localparam integer FINE_STAGES = 9;
  localparam integer SLOT_BUS_W = ZR_DUAL_SLOTS * ZR_SMP_W;
  localparam integer REM_W = 8;
  localparam [REM_W-1:0] BEAT_SMPS = ZR_SMPS[REM_W-1:0];
  localparam [REM_W-1:0] DUAL_SPAN = ZR_DUAL_SPAN[REM_W-1:0];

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
  input wire [ZR_TR_GEAR_W-1:0] csr_tr_gkp;
  input wire [ZR_TR_GEAR_W-1:0] csr_tr_gki;
  input wire mon_tim_lock;
  output wire [SMP_BUS_W-1:0] tr_xi;
  output wire [SMP_BUS_W-1:0] tr_xq;
  output wire [SMP_BUS_W-1:0] tr_yi;
  output wire [SMP_BUS_W-1:0] tr_yq;
  output wire [ZR_SB_W-1:0] tr_sb;
  output wire tr_sat;
  output wire [MU_W-1:0] tr_fine;
  output wire [ZR_SYN_W-1:0] syn_phase;
  output wire syn_stb;
  input wire [SLOT_BUS_W-1:0] fe_dual_xi;
  input wire [SLOT_BUS_W-1:0] fe_dual_xq;
  input wire [SLOT_BUS_W-1:0] fe_dual_yi;
  input wire [SLOT_BUS_W-1:0] fe_dual_yq;
  output wire [SLOT_BUS_W-1:0] tr_dual_xi;
  output wire [SLOT_BUS_W-1:0] tr_dual_xq;
  output wire [SLOT_BUS_W-1:0] tr_dual_yi;
  output wire [SLOT_BUS_W-1:0] tr_dual_yq;

  reg [ZR_SB_W-1:0] tr_sb_q[1:SB_STAGES];
  reg [LANES_BUS_W-1:0] tr_out_q[5:OUT_STAGE];
  reg [MU_W-1:0] tr_mu_q[1:FINE_STAGES];
  reg tr_sat_q[1:FINE_STAGES];

  wire [SMP_BUS_W-1:0] tr_y_xi_s4;
  wire [SMP_BUS_W-1:0] tr_y_xq_s4;
  wire [SMP_BUS_W-1:0] tr_y_yi_s4;
  wire [SMP_BUS_W-1:0] tr_y_yq_s4;
  wire [COEF_BUS_W-1:0] tr_coef_s1;
  wire [ERR_W-1:0] tr_err_s8;
  wire [MU_W-1:0] tr_mu_c1;
  wire tr_sat_c1;

  // main switch point Q of the beat at each stage
  reg [REM_W-1:0] tr_q_rem_q;
  reg tr_q_pend_q;
  reg [REM_W-1:0] tr_q_rem_now;
  reg tr_q_pend_now;
  reg tr_qhit_q[1:SB_STAGES];
  reg [ZR_SOFF_W-1:0] tr_qoff_q[1:SB_STAGES];
  reg [ZR_SB_W-1:0] tr_loop_sb_s7;
  reg [ZR_SB_W-1:0] tr_loop_sb_s8;


  // delay the sideband
  always @(posedge clk or negedge rst_n) begin : tr_sb_seq
    integer stage;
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

  // find Q, ZR_DUAL_SPAN samples after the scmt sample
  always @* begin
    tr_q_pend_now = fe_sb[ZR_SB_SCMT] || tr_q_pend_q;
    if (fe_sb[ZR_SB_SCMT]) begin
      tr_q_rem_now = {{(REM_W - ZR_SOFF_W) {1'b0}}, fe_sb[ZR_SB_SOFF_LSB+:ZR_SOFF_W]} + DUAL_SPAN;
    end else begin
      tr_q_rem_now = tr_q_rem_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin : tr_q_rem_seq
    integer stage;
    if (!rst_n) begin
      tr_q_rem_q  <= {REM_W{1'b0}};
      tr_q_pend_q <= 1'b0;
      for (stage = 1; stage <= SB_STAGES; stage = stage + 1) begin
        tr_qhit_q[stage] <= 1'b0;
        tr_qoff_q[stage] <= {ZR_SOFF_W{1'b0}};
      end
    end else begin
      tr_q_rem_q   <= tr_q_rem_now - BEAT_SMPS;
      tr_q_pend_q  <= tr_q_pend_now && (tr_q_rem_now >= BEAT_SMPS);
      tr_qhit_q[1] <= tr_q_pend_now && (tr_q_rem_now < BEAT_SMPS);
      tr_qoff_q[1] <= tr_q_rem_now[ZR_SOFF_W-1:0];
      for (stage = 2; stage <= SB_STAGES; stage = stage + 1) begin
        tr_qhit_q[stage] <= tr_qhit_q[stage-1];
        tr_qoff_q[stage] <= tr_qoff_q[stage-1];
      end
    end
  end

  // hand the loop the switch point Q in place of P
  always @* begin
    tr_loop_sb_s7 = tr_sb_q[7];
    tr_loop_sb_s7[ZR_SB_SCMT] = tr_qhit_q[7];
    tr_loop_sb_s7[ZR_SB_SOFF_LSB+:ZR_SOFF_W] = tr_qoff_q[7];
    tr_loop_sb_s8 = tr_sb_q[8];
    tr_loop_sb_s8[ZR_SB_SCMT] = tr_qhit_q[8];
    tr_loop_sb_s8[ZR_SB_SOFF_LSB+:ZR_SOFF_W] = tr_qoff_q[8];
  end

  // interpolate
  zr_tr_farrow u_farrow_xi (
      .clk        (clk),
      .rst_n      (rst_n),
      .farrow_in  (fe_xi),
      .vld_in     (fe_sb[ZR_SB_VLD]),
      .coef_s1    (tr_coef_s1),
      .farrow_y_s4(tr_y_xi_s4)
  );

  zr_tr_farrow u_farrow_xq (
      .clk        (clk),
      .rst_n      (rst_n),
      .farrow_in  (fe_xq),
      .vld_in     (fe_sb[ZR_SB_VLD]),
      .coef_s1    (tr_coef_s1),
      .farrow_y_s4(tr_y_xq_s4)
  );

  zr_tr_farrow u_farrow_yi (
      .clk        (clk),
      .rst_n      (rst_n),
      .farrow_in  (fe_yi),
      .vld_in     (fe_sb[ZR_SB_VLD]),
      .coef_s1    (tr_coef_s1),
      .farrow_y_s4(tr_y_yi_s4)
  );

  zr_tr_farrow u_farrow_yq (
      .clk        (clk),
      .rst_n      (rst_n),
      .farrow_in  (fe_yq),
      .vld_in     (fe_sb[ZR_SB_VLD]),
      .coef_s1    (tr_coef_s1),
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
      .clk         (clk),
      .rst_n       (rst_n),
      .loop_err_s8 (tr_err_s8),
      .loop_sb_s7  (tr_loop_sb_s7),
      .loop_sb_s8  (tr_loop_sb_s8),
      .csr_tr_en   (csr_tr_en),
      .csr_tr_kp   (csr_tr_kp),
      .csr_tr_ki   (csr_tr_ki),
      .csr_tr_dly  (csr_tr_dly),
      .csr_tr_ivl  (csr_tr_ivl),
      .csr_tr_gkp  (csr_tr_gkp),
      .csr_tr_gki  (csr_tr_gki),
      .mon_tim_lock(mon_tim_lock),
      .loop_mu_c1  (tr_mu_c1),
      .loop_sat_c1 (tr_sat_c1),
      .syn_phase   (syn_phase),
      .syn_stb     (syn_stb)
  );

  // compute the weights
  zr_tr_coef u_coef (
      .clk       (clk),
      .rst_n     (rst_n),
      .coef_mu_c1(tr_mu_c1),
      .coef_c5   (tr_coef_s1)
  );

  // interpolate the dual-path samples
  zr_tr_dual u_dual (
      .clk       (clk),
      .rst_n     (rst_n),
      .fe_sb     (fe_sb),
      .fe_dual_xi(fe_dual_xi),
      .fe_dual_xq(fe_dual_xq),
      .fe_dual_yi(fe_dual_yi),
      .fe_dual_yq(fe_dual_yq),
      .coef_s1   (tr_coef_s1),
      .tr_dual_xi(tr_dual_xi),
      .tr_dual_xq(tr_dual_xq),
      .tr_dual_yi(tr_dual_yi),
      .tr_dual_yq(tr_dual_yq)
  );

  // delay the samples to the output
  always @(posedge clk) begin
    tr_out_q[5] <= {tr_y_yq_s4, tr_y_yi_s4, tr_y_xq_s4, tr_y_xi_s4};
    tr_out_q[6] <= tr_out_q[5];
  end

  // align the fine phase with its beat
  always @(posedge clk or negedge rst_n) begin : tr_mu_seq
    integer stage;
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
