// Front-end Gram-Schmidt block sums and loop, one polarization

module zr_fe_gs_acc (
    clk,
    rst_n,
    acc_yi_s9,
    acc_yq_s9,
    acc_vld_s12,
    acc_clr_s12,
    acc_done_s12,
    acc_done_s13,
    acc_shift_s12,
    acc_target_s13,
    acc_upd_s14,
    acc_gi,
    acc_gq,
    acc_cross,
    acc_dual_gi,
    acc_dual_gq,
    acc_dual_cross
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer SMP_BUS_W = ZR_SMPS * ZR_SMP_W;
  localparam integer COEF_FRAC = ZR_GAIN_FRAC;
  localparam integer RHO_W = 16;
  localparam integer CROSS_W = 18;
  localparam integer SQ_W = 2 * ZR_SMP_W;
  localparam integer GROUP = 16;
  localparam integer GROUPS = (ZR_SMPS + GROUP - 1) / GROUP;
  localparam integer GROUP_W = SQ_W + 4;
  localparam integer BEAT_W = GROUP_W + 4;
  localparam integer ACC_W = 48;
  localparam integer ERR_W = ACC_W + 1;
  localparam integer INC_W = ERR_W + 1;
  localparam integer SHIFT_W = 5;
  localparam integer CROSS_PROD_W = ZR_GAIN_W + 1 + RHO_W;
  localparam [ZR_GAIN_W-1:0] GAIN_ONE = ZR_RST_GAIN[ZR_GAIN_W-1:0];
  localparam integer SAT_ACC_W = RHO_W;
  localparam integer SAT_INC_W = INC_W;
  localparam integer SAT_SUM_W = INC_W;

  `include "zr_sat_fn.vh"

  input wire clk;
  input wire rst_n;
  input wire [SMP_BUS_W-1:0] acc_yi_s9;
  input wire [SMP_BUS_W-1:0] acc_yq_s9;
  input wire acc_vld_s12;
  input wire acc_clr_s12;
  input wire acc_done_s12;
  input wire acc_done_s13;
  input wire [SHIFT_W-1:0] acc_shift_s12;
  input wire [ACC_W-1:0] acc_target_s13;
  input wire acc_upd_s14;
  output wire [ZR_GAIN_W-1:0] acc_gi;
  output wire [ZR_GAIN_W-1:0] acc_gq;
  output wire [CROSS_W-1:0] acc_cross;
  output wire [ZR_GAIN_W-1:0] acc_dual_gi;
  output wire [ZR_GAIN_W-1:0] acc_dual_gq;
  output wire [CROSS_W-1:0] acc_dual_cross;

  // estimator registers
  wire signed [SQ_W-1:0] sq_ii_s10[0:ZR_SMPS-1];
  wire signed [SQ_W-1:0] sq_qq_s10[0:ZR_SMPS-1];
  wire signed [SQ_W-1:0] sq_iq_s10[0:ZR_SMPS-1];
  reg signed [GROUP_W-1:0] grp_ii_s11[0:GROUPS-1];
  reg signed [GROUP_W-1:0] grp_qq_s11[0:GROUPS-1];
  reg signed [GROUP_W-1:0] grp_iq_s11[0:GROUPS-1];
  reg signed [BEAT_W-1:0] beat_ii_s12;
  reg signed [BEAT_W-1:0] beat_qq_s12;
  reg signed [BEAT_W-1:0] beat_iq_s12;

  // loop state
  reg signed [ACC_W-1:0] acc_ii_q;
  reg signed [ACC_W-1:0] acc_qq_q;
  reg signed [ACC_W-1:0] acc_iq_q;
  reg signed [ACC_W-1:0] tot_ii_q;
  reg signed [ACC_W-1:0] tot_qq_q;
  reg signed [ACC_W-1:0] tot_iq_q;
  reg [SHIFT_W-1:0] shift_s13;
  reg signed [ERR_W-1:0] half_s13;
  reg signed [INC_W-1:0] inc_gi_q;
  reg signed [INC_W-1:0] inc_gq_q;
  reg signed [INC_W-1:0] inc_rho_q;
  reg [ZR_GAIN_W-1:0] next_gi_q;
  reg [ZR_GAIN_W-1:0] next_gq_q;
  reg signed [RHO_W-1:0] next_rho_q;
  reg [ZR_GAIN_W-1:0] act_gi_q;
  reg [ZR_GAIN_W-1:0] act_gq_q;
  reg signed [CROSS_W-1:0] act_cross_q;
  reg upd_s15;
  reg [ZR_GAIN_W-1:0] dual_gi_q;
  reg [ZR_GAIN_W-1:0] dual_gq_q;
  reg signed [CROSS_W-1:0] dual_cross_q;

  reg signed [GROUP_W-1:0] grp_ii[0:GROUPS-1];
  reg signed [GROUP_W-1:0] grp_qq[0:GROUPS-1];
  reg signed [GROUP_W-1:0] grp_iq[0:GROUPS-1];
  reg signed [BEAT_W-1:0] beat_ii;
  reg signed [BEAT_W-1:0] beat_qq;
  reg signed [BEAT_W-1:0] beat_iq;
  reg signed [ACC_W-1:0] acc_ii_sum;
  reg signed [ACC_W-1:0] acc_qq_sum;
  reg signed [ACC_W-1:0] acc_iq_sum;
  reg signed [ERR_W-1:0] err_gi;
  reg signed [ERR_W-1:0] err_gq;
  reg signed [ERR_W-1:0] err_rho;
  reg signed [INC_W-1:0] gi_sum;
  reg signed [INC_W-1:0] gq_sum;
  reg [ZR_GAIN_W-1:0] gi_next;
  reg [ZR_GAIN_W-1:0] gq_next;
  reg signed [RHO_W-1:0] rho_next;
  reg signed [CROSS_PROD_W-1:0] cross_prod;
  reg signed [CROSS_PROD_W-COEF_FRAC-1:0] cross_round;
  reg signed [CROSS_W-1:0] cross_next;


  // square the orthogonalized samples
  genvar k;
  generate
    for (k = 0; k < ZR_SMPS; k = k + 1) begin : g_square
      zr_fe_gs_square u_square (
          .clk          (clk),
          .square_i_s9  (acc_yi_s9[ZR_SMP_W*k+:ZR_SMP_W]),
          .square_q_s9  (acc_yq_s9[ZR_SMP_W*k+:ZR_SMP_W]),
          .square_ii_s10(sq_ii_s10[k]),
          .square_qq_s10(sq_qq_s10[k]),
          .square_iq_s10(sq_iq_s10[k])
      );
    end
  endgenerate

  // sum in groups
  always @* begin : grp_ii_comb
    integer s;
    integer g;
    for (g = 0; g < GROUPS; g = g + 1) begin
      grp_ii[g] = {GROUP_W{1'b0}};
      grp_qq[g] = {GROUP_W{1'b0}};
      grp_iq[g] = {GROUP_W{1'b0}};
      for (s = GROUP * g; s < GROUP * g + GROUP; s = s + 1) begin
        if (s < ZR_SMPS) begin
          grp_ii[g] = grp_ii[g] + {{(GROUP_W - SQ_W) {sq_ii_s10[s][SQ_W-1]}}, sq_ii_s10[s]};
          grp_qq[g] = grp_qq[g] + {{(GROUP_W - SQ_W) {sq_qq_s10[s][SQ_W-1]}}, sq_qq_s10[s]};
          grp_iq[g] = grp_iq[g] + {{(GROUP_W - SQ_W) {sq_iq_s10[s][SQ_W-1]}}, sq_iq_s10[s]};
        end
      end
    end
  end

  always @(posedge clk) begin : grp_ii_seq
    integer g;
    for (g = 0; g < GROUPS; g = g + 1) begin
      grp_ii_s11[g] <= grp_ii[g];
      grp_qq_s11[g] <= grp_qq[g];
      grp_iq_s11[g] <= grp_iq[g];
    end
  end

  // sum the beat
  always @* begin : beat_ii_comb
    integer g;
    beat_ii = {BEAT_W{1'b0}};
    beat_qq = {BEAT_W{1'b0}};
    beat_iq = {BEAT_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      beat_ii = beat_ii + {{(BEAT_W - GROUP_W) {grp_ii_s11[g][GROUP_W-1]}}, grp_ii_s11[g]};
      beat_qq = beat_qq + {{(BEAT_W - GROUP_W) {grp_qq_s11[g][GROUP_W-1]}}, grp_qq_s11[g]};
      beat_iq = beat_iq + {{(BEAT_W - GROUP_W) {grp_iq_s11[g][GROUP_W-1]}}, grp_iq_s11[g]};
    end
  end

  always @(posedge clk) begin
    beat_ii_s12 <= beat_ii;
    beat_qq_s12 <= beat_qq;
    beat_iq_s12 <= beat_iq;
  end

  // accumulate the block
  always @* begin
    acc_ii_sum = (acc_clr_s12 ? {ACC_W{1'b0}} : acc_ii_q)
        + (acc_vld_s12 ? {{(ACC_W - BEAT_W) {beat_ii_s12[BEAT_W-1]}}, beat_ii_s12} : {ACC_W{1'b0}});
    acc_qq_sum = (acc_clr_s12 ? {ACC_W{1'b0}} : acc_qq_q)
        + (acc_vld_s12 ? {{(ACC_W - BEAT_W) {beat_qq_s12[BEAT_W-1]}}, beat_qq_s12} : {ACC_W{1'b0}});
    acc_iq_sum = (acc_clr_s12 ? {ACC_W{1'b0}} : acc_iq_q)
        + (acc_vld_s12 ? {{(ACC_W - BEAT_W) {beat_iq_s12[BEAT_W-1]}}, beat_iq_s12} : {ACC_W{1'b0}});
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_ii_q <= {ACC_W{1'b0}};
      acc_qq_q <= {ACC_W{1'b0}};
      acc_iq_q <= {ACC_W{1'b0}};
      tot_ii_q <= {ACC_W{1'b0}};
      tot_qq_q <= {ACC_W{1'b0}};
      tot_iq_q <= {ACC_W{1'b0}};
    end else begin
      acc_ii_q <= acc_done_s12 ? {ACC_W{1'b0}} : acc_ii_sum;
      acc_qq_q <= acc_done_s12 ? {ACC_W{1'b0}} : acc_qq_sum;
      acc_iq_q <= acc_done_s12 ? {ACC_W{1'b0}} : acc_iq_sum;
      if (acc_done_s12) begin
        tot_ii_q <= acc_ii_sum;
        tot_qq_q <= acc_qq_sum;
        tot_iq_q <= acc_iq_sum;
      end
    end
  end

  // Take the step shift a cycle early and register it with its rounding
  // half here, so that the shifters of the three steps start from a
  // register next to them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_s13 <= {SHIFT_W{1'b0}};
      half_s13  <= {ERR_W{1'b0}};
    end else begin
      shift_s13 <= acc_shift_s12;
      if (acc_shift_s12 == {SHIFT_W{1'b0}}) begin
        half_s13 <= {ERR_W{1'b0}};
      end else begin
        half_s13 <= $signed({{(ERR_W - 1) {1'b0}}, 1'b1}) <<< (acc_shift_s12 - 1'b1);
      end
    end
  end

  // form the rounded steps of a complete block
  always @* begin
    err_gi  = {1'b0, acc_target_s13} - {tot_ii_q[ACC_W-1], tot_ii_q} + half_s13;
    err_gq  = {1'b0, acc_target_s13} - {tot_qq_q[ACC_W-1], tot_qq_q} + half_s13;
    err_rho = {tot_iq_q[ACC_W-1], tot_iq_q} + half_s13;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_gi_q  <= {INC_W{1'b0}};
      inc_gq_q  <= {INC_W{1'b0}};
      inc_rho_q <= {INC_W{1'b0}};
    end else if (acc_done_s13) begin
      inc_gi_q  <= $signed({err_gi[ERR_W-1], err_gi}) >>> shift_s13;
      inc_gq_q  <= $signed({err_gq[ERR_W-1], err_gq}) >>> shift_s13;
      inc_rho_q <= $signed({err_rho[ERR_W-1], err_rho}) >>> shift_s13;
    end
  end

  // step and saturate the coefficients
  always @* begin
    gi_sum = $signed({{(INC_W - ZR_GAIN_W) {1'b0}}, next_gi_q}) + inc_gi_q;
    gq_sum = $signed({{(INC_W - ZR_GAIN_W) {1'b0}}, next_gq_q}) + inc_gq_q;
    if (gi_sum[INC_W-1]) begin
      gi_next = {ZR_GAIN_W{1'b0}};
    end else if (gi_sum[INC_W-2:ZR_GAIN_W] != {(INC_W - 1 - ZR_GAIN_W) {1'b0}}) begin
      gi_next = {ZR_GAIN_W{1'b1}};
    end else begin
      gi_next = gi_sum[ZR_GAIN_W-1:0];
    end
    if (gq_sum[INC_W-1]) begin
      gq_next = {ZR_GAIN_W{1'b0}};
    end else if (gq_sum[INC_W-2:ZR_GAIN_W] != {(INC_W - 1 - ZR_GAIN_W) {1'b0}}) begin
      gq_next = {ZR_GAIN_W{1'b1}};
    end else begin
      gq_next = gq_sum[ZR_GAIN_W-1:0];
    end
    rho_next = sat_add(next_rho_q, inc_rho_q);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_gi_q  <= GAIN_ONE;
      next_gq_q  <= GAIN_ONE;
      next_rho_q <= {RHO_W{1'b0}};
    end else if (acc_upd_s14) begin
      next_gi_q  <= gi_next;
      next_gq_q  <= gq_next;
      next_rho_q <= rho_next;
    end
  end

  // load the coefficients in use with the cross term
  always @* begin
    cross_prod = $signed({1'b0, next_gq_q}) * next_rho_q;
    cross_prod = cross_prod +
        $signed({{(CROSS_PROD_W - COEF_FRAC) {1'b0}}, 1'b1, {(COEF_FRAC - 1) {1'b0}}});
    cross_round = cross_prod[CROSS_PROD_W-1:COEF_FRAC];
    if (cross_round > $signed(
            {{(CROSS_PROD_W - COEF_FRAC - CROSS_W + 1) {1'b0}}, {(CROSS_W - 1) {1'b1}}}
        )) begin
      cross_next = {1'b0, {(CROSS_W - 1) {1'b1}}};
    end else if (cross_round < $signed(
            {{(CROSS_PROD_W - COEF_FRAC - CROSS_W + 1) {1'b1}}, {(CROSS_W - 1) {1'b0}}}
        )) begin
      cross_next = {1'b1, {(CROSS_W - 1) {1'b0}}};
    end else begin
      cross_next = cross_round[CROSS_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_gi_q    <= GAIN_ONE;
      act_gq_q    <= GAIN_ONE;
      act_cross_q <= {CROSS_W{1'b0}};
    end else begin
      act_gi_q    <= next_gi_q;
      act_gq_q    <= next_gq_q;
      act_cross_q <= cross_next;
    end
  end

  // Copy the coefficients in use for the dual path, so that act_*_q drive
  // only the multipliers of this stage. A copy loaded at every edge would be
  // merged with act_*_q in synthesis. It loads only after an update of
  // next_*_q instead, at the one edge where act_*_q take the new values.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_s15      <= 1'b0;
      dual_gi_q    <= GAIN_ONE;
      dual_gq_q    <= GAIN_ONE;
      dual_cross_q <= {CROSS_W{1'b0}};
    end else begin
      upd_s15 <= acc_upd_s14;
      if (upd_s15) begin
        dual_gi_q    <= next_gi_q;
        dual_gq_q    <= next_gq_q;
        dual_cross_q <= cross_next;
      end
    end
  end

  assign acc_gi = act_gi_q;
  assign acc_gq = act_gq_q;
  assign acc_cross = act_cross_q;
  assign acc_dual_gi = dual_gi_q;
  assign acc_dual_gq = dual_gq_q;
  assign acc_dual_cross = dual_cross_q;

endmodule
