// Equalizer error, one update slot

module zr_err_slot (
    clk,
    rst_n,
    slot_zxi,
    slot_zxq,
    slot_zyi,
    slot_zyq,
    slot_new_s1,
    csr_fmt,
    csr_cma_r2,
    csr_qpsk_r2,
    csr_qam_r2a,
    csr_qam_r2b,
    csr_qam_r2c,
    csr_qam_thr_lo,
    csr_qam_thr_hi,
    act_fmt,
    act_cma_r2,
    act_qpsk_r2,
    act_qam_r2a,
    act_qam_r2b,
    act_qam_r2c,
    act_qam_thr_lo,
    act_qam_thr_hi,
    slot_rde_s2,
    slot_rde_reinit_s2,
    slot_reinit_done,
    slot_x_offset,
    slot_y_offset,
    slot_exi,
    slot_exq,
    slot_eyi,
    slot_eyq,
    slot_xq_s3,
    slot_xq_sq_s3,
    slot_yq_s3,
    slot_yq_sq_s3
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer POW_W = 2 * ZR_SMP_W;
  localparam integer DIST_W = POW_W + 1;
  localparam integer R2_FRAC = 14;
  localparam integer R2_ALIGN = 2 * ZR_SMP_FRAC - R2_FRAC;
  localparam integer R2_PAD = DIST_W - ZR_R2_W - R2_ALIGN;
  localparam integer DIST_LO_W = 13;
  localparam integer DIST_HI_W = DIST_W - DIST_LO_W;
  localparam integer PP_LO_W = ZR_SMP_W + DIST_LO_W + 1;
  localparam integer PP_HI_W = ZR_SMP_W + DIST_HI_W;
  localparam integer PROD_W = ZR_SMP_W + DIST_W;
  localparam integer RND_SHIFT = 3 * ZR_SMP_FRAC - ZR_ERR_FRAC;
  localparam integer RND_W = PROD_W - RND_SHIFT;
  localparam signed [PROD_W-1:0] RND_HALF = 1 << (RND_SHIFT - 1);
  localparam signed [RND_W-1:0] ERR_MAX = (1 << (ZR_ERR_W - 1)) - 1;
  localparam signed [RND_W-1:0] ERR_MIN = -(1 << (ZR_ERR_W - 1));
  localparam integer Q_W = 16;
  localparam integer Q_SQ_W = 2 * Q_W;
  localparam integer OFFSET_W = 18;
  localparam RST_QAM = ZR_RST_FMT != ZR_FMT_QPSK;
  localparam [ZR_R2_W-1:0] RST_R2_ONE =
      RST_QAM ? ZR_RST_CMA_R2[ZR_R2_W-1:0] : ZR_RST_QPSK_R2[ZR_R2_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [ZR_SMP_W-1:0] slot_zxi;
  input wire [ZR_SMP_W-1:0] slot_zxq;
  input wire [ZR_SMP_W-1:0] slot_zyi;
  input wire [ZR_SMP_W-1:0] slot_zyq;
  input wire slot_new_s1;
  input wire csr_fmt;
  input wire [ZR_R2_W-1:0] csr_cma_r2;
  input wire [ZR_R2_W-1:0] csr_qpsk_r2;
  input wire [ZR_R2_W-1:0] csr_qam_r2a;
  input wire [ZR_R2_W-1:0] csr_qam_r2b;
  input wire [ZR_R2_W-1:0] csr_qam_r2c;
  input wire [ZR_R2_W-1:0] csr_qam_thr_lo;
  input wire [ZR_R2_W-1:0] csr_qam_thr_hi;
  input wire act_fmt;
  input wire [ZR_R2_W-1:0] act_cma_r2;
  input wire [ZR_R2_W-1:0] act_qpsk_r2;
  input wire [ZR_R2_W-1:0] act_qam_r2a;
  input wire [ZR_R2_W-1:0] act_qam_r2b;
  input wire [ZR_R2_W-1:0] act_qam_r2c;
  input wire [ZR_R2_W-1:0] act_qam_thr_lo;
  input wire [ZR_R2_W-1:0] act_qam_thr_hi;
  input wire slot_rde_s2;
  input wire slot_rde_reinit_s2;
  input wire slot_reinit_done;
  input wire [OFFSET_W-1:0] slot_x_offset;
  input wire [OFFSET_W-1:0] slot_y_offset;
  output wire [ZR_ERR_W-1:0] slot_exi;
  output wire [ZR_ERR_W-1:0] slot_exq;
  output wire [ZR_ERR_W-1:0] slot_eyi;
  output wire [ZR_ERR_W-1:0] slot_eyq;
  output reg [Q_W-1:0] slot_xq_s3;
  output reg [Q_SQ_W-1:0] slot_xq_sq_s3;
  output reg [Q_W-1:0] slot_yq_s3;
  output reg [Q_SQ_W-1:0] slot_yq_sq_s3;

  // Put an unsigned Q2.14 value on the power grid
  function automatic [DIST_W-1:0] align_r2;
    input [ZR_R2_W-1:0] r2;
    begin
      align_r2 = {{R2_PAD{1'b0}}, r2, {R2_ALIGN{1'b0}}};
    end
  endfunction

  // Put an unsigned Q2.14 threshold on the power grid
  function automatic [POW_W-1:0] align_thr;
    input [ZR_R2_W-1:0] thr;
    begin
      align_thr = {{(R2_PAD - 1) {1'b0}}, thr, {R2_ALIGN{1'b0}}};
    end
  endfunction

  // Join the two partial products
  function automatic signed [PROD_W-1:0] pp_sum;
    input signed [PP_HI_W-1:0] hi;
    input signed [PP_LO_W-1:0] lo;
    begin
      pp_sum = {{(PROD_W - PP_HI_W - DIST_LO_W) {hi[PP_HI_W-1]}}, hi, {DIST_LO_W{1'b0}}}
          + {{(PROD_W - PP_LO_W) {lo[PP_LO_W-1]}}, lo};
    end
  endfunction

  // Round half up to Q2.10 and saturate
  // verilator lint_off UNUSEDSIGNAL
  function automatic [ZR_ERR_W-1:0] err_round;
    input signed [PROD_W-1:0] prod;
    reg signed [PROD_W-1:0] biased;
    reg signed [ RND_W-1:0] rounded;
    begin
      biased  = prod + RND_HALF;
      rounded = biased[PROD_W-1:RND_SHIFT];
      if (rounded > ERR_MAX) begin
        err_round = ERR_MAX[ZR_ERR_W-1:0];
      end else if (rounded < ERR_MIN) begin
        err_round = ERR_MIN[ZR_ERR_W-1:0];
      end else begin
        err_round = rounded[ZR_ERR_W-1:0];
      end
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  wire [DIST_W-1:0] x_offset_ext = {
    {(DIST_W - OFFSET_W) {slot_x_offset[OFFSET_W-1]}}, slot_x_offset
  };
  wire [DIST_W-1:0] y_offset_ext = {
    {(DIST_W - OFFSET_W) {slot_y_offset[OFFSET_W-1]}}, slot_y_offset
  };

  reg signed [ZR_SMP_W-1:0] s1_zxi;
  reg signed [ZR_SMP_W-1:0] s1_zxq;
  reg signed [ZR_SMP_W-1:0] s1_zyi;
  reg signed [ZR_SMP_W-1:0] s1_zyq;
  reg signed [ZR_SMP_W-1:0] s2_zxi;
  reg signed [ZR_SMP_W-1:0] s2_zxq;
  reg signed [ZR_SMP_W-1:0] s2_zyi;
  reg signed [ZR_SMP_W-1:0] s2_zyq;
  reg [POW_W-1:0] s2_xpow;
  reg [POW_W-1:0] s2_ypow;
  reg signed [ZR_SMP_W-1:0] s3_zxi;
  reg signed [ZR_SMP_W-1:0] s3_zxq;
  reg signed [ZR_SMP_W-1:0] s3_zyi;
  reg signed [ZR_SMP_W-1:0] s3_zyq;
  reg signed [DIST_W-1:0] s3_xdist;
  reg signed [DIST_W-1:0] s3_ydist;
  reg signed [PP_LO_W-1:0] s4_xi_lo;
  reg signed [PP_HI_W-1:0] s4_xi_hi;
  reg signed [PP_LO_W-1:0] s4_xq_lo;
  reg signed [PP_HI_W-1:0] s4_xq_hi;
  reg signed [PP_LO_W-1:0] s4_yi_lo;
  reg signed [PP_HI_W-1:0] s4_yi_hi;
  reg signed [PP_LO_W-1:0] s4_yq_lo;
  reg signed [PP_HI_W-1:0] s4_yq_hi;
  reg [ZR_ERR_W-1:0] s5_exi;
  reg [ZR_ERR_W-1:0] s5_exq;
  reg [ZR_ERR_W-1:0] s5_eyi;
  reg [ZR_ERR_W-1:0] s5_eyq;

  // Square and sum
  wire [POW_W-1:0] xpow = s1_zxi * s1_zxi + s1_zxq * s1_zxq;
  wire [POW_W-1:0] ypow = s1_zyi * s1_zyi + s1_zyq * s1_zyq;

  // pick the slot's settings in stage 1
  wire use_new = slot_new_s1;
  wire fmt = use_new ? csr_fmt : act_fmt;
  wire qpsk = fmt == ZR_FMT_QPSK[0];
  wire [ZR_R2_W-1:0] cma_r2 = use_new ? csr_cma_r2 : act_cma_r2;
  wire [ZR_R2_W-1:0] qpsk_r2 = use_new ? csr_qpsk_r2 : act_qpsk_r2;
  reg s2_qam;
  reg [ZR_R2_W-1:0] s2_r2_one;
  reg [ZR_R2_W-1:0] r2a;
  reg [ZR_R2_W-1:0] r2b;
  reg [ZR_R2_W-1:0] r2c;
  reg [ZR_R2_W-1:0] thr_lo;
  reg [ZR_R2_W-1:0] thr_hi;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_qam    <= RST_QAM;
      s2_r2_one <= RST_R2_ONE;
      r2a       <= ZR_RST_QAM_R2A[ZR_R2_W-1:0];
      r2b       <= ZR_RST_QAM_R2B[ZR_R2_W-1:0];
      r2c       <= ZR_RST_QAM_R2C[ZR_R2_W-1:0];
      thr_lo    <= ZR_RST_QAM_THR_LO[ZR_R2_W-1:0];
      thr_hi    <= ZR_RST_QAM_THR_HI[ZR_R2_W-1:0];
    end else begin
      s2_qam    <= !qpsk;
      s2_r2_one <= qpsk ? qpsk_r2 : cma_r2;
      r2a       <= use_new ? csr_qam_r2a : act_qam_r2a;
      r2b       <= use_new ? csr_qam_r2b : act_qam_r2b;
      r2c       <= use_new ? csr_qam_r2c : act_qam_r2c;
      thr_lo    <= use_new ? csr_qam_thr_lo : act_qam_thr_lo;
      thr_hi    <= use_new ? csr_qam_thr_hi : act_qam_thr_hi;
    end
  end

  // Take the mode from the parent's registers. Only the Y reinit pulse of
  // zr_upd, itself a flop, picks between the two decisions of the beat.
  wire rde = slot_reinit_done ? slot_rde_reinit_s2 : slot_rde_s2;
  wire rings = s2_qam & rde;
  wire [ZR_R2_W-1:0] r2_one = s2_r2_one;

  // Subtract every candidate radius in parallel so that the compare
  // and the subtract do not chain in one cycle.
  wire [DIST_W-1:0] x_one = align_r2(r2_one) + x_offset_ext - {1'b0, s2_xpow};
  wire [DIST_W-1:0] x_a = align_r2(r2a) + x_offset_ext - {1'b0, s2_xpow};
  wire [DIST_W-1:0] x_b = align_r2(r2b) + x_offset_ext - {1'b0, s2_xpow};
  wire [DIST_W-1:0] x_c = align_r2(r2c) + x_offset_ext - {1'b0, s2_xpow};
  wire x_lo = s2_xpow < align_thr(thr_lo);
  wire x_mid = s2_xpow < align_thr(thr_hi);
  wire [DIST_W-1:0] y_one = align_r2(r2_one) + y_offset_ext - {1'b0, s2_ypow};
  wire [DIST_W-1:0] y_a = align_r2(r2a) + y_offset_ext - {1'b0, s2_ypow};
  wire [DIST_W-1:0] y_b = align_r2(r2b) + y_offset_ext - {1'b0, s2_ypow};
  wire [DIST_W-1:0] y_c = align_r2(r2c) + y_offset_ext - {1'b0, s2_ypow};
  wire y_lo = s2_ypow < align_thr(thr_lo);
  wire y_mid = s2_ypow < align_thr(thr_hi);

  // Select the ring with an AND-OR of one-hot terms. A mux would let
  // synthesis share one subtractor behind it, which puts the late ring
  // decision in front of the carry chain.
  wire [DIST_W-1:0] x_pick_one = {DIST_W{!rings}};
  wire [DIST_W-1:0] x_pick_a = {DIST_W{rings & x_lo}};
  wire [DIST_W-1:0] x_pick_b = {DIST_W{rings & !x_lo & x_mid}};
  wire [DIST_W-1:0] x_pick_c = {DIST_W{rings & !x_lo & !x_mid}};
  wire [DIST_W-1:0] y_pick_one = {DIST_W{!rings}};
  wire [DIST_W-1:0] y_pick_a = {DIST_W{rings & y_lo}};
  wire [DIST_W-1:0] y_pick_b = {DIST_W{rings & !y_lo & y_mid}};
  wire [DIST_W-1:0] y_pick_c = {DIST_W{rings & !y_lo & !y_mid}};
  wire        [   DIST_W-1:0] xdist = (x_pick_one & x_one) | (x_pick_a & x_a)
      | (x_pick_b & x_b) | (x_pick_c & x_c);
  wire        [   DIST_W-1:0] ydist = (y_pick_one & y_one) | (y_pick_a & y_a)
      | (y_pick_b & y_b) | (y_pick_c & y_c);

  // Split the distance for a two-cycle multiply
  wire signed [DIST_LO_W:0] xd_lo = {1'b0, s3_xdist[DIST_LO_W-1:0]};
  wire signed [DIST_HI_W-1:0] xd_hi = s3_xdist[DIST_W-1:DIST_LO_W];
  wire signed [DIST_LO_W:0] yd_lo = {1'b0, s3_ydist[DIST_LO_W-1:0]};
  wire signed [DIST_HI_W-1:0] yd_hi = s3_ydist[DIST_W-1:DIST_LO_W];
  wire signed [PP_LO_W-1:0] xi_lo = s3_zxi * xd_lo;
  wire signed [PP_HI_W-1:0] xi_hi = s3_zxi * xd_hi;
  wire signed [PP_LO_W-1:0] xq_lo = s3_zxq * xd_lo;
  wire signed [PP_HI_W-1:0] xq_hi = s3_zxq * xd_hi;
  wire signed [PP_LO_W-1:0] yi_lo = s3_zyi * yd_lo;
  wire signed [PP_HI_W-1:0] yi_hi = s3_zyi * yd_hi;
  wire signed [PP_LO_W-1:0] yq_lo = s3_zyq * yd_lo;
  wire signed [PP_HI_W-1:0] yq_hi = s3_zyq * yd_hi;

  // Add the partial products
  wire signed [PROD_W-1:0] xi_prod = pp_sum(s4_xi_hi, s4_xi_lo);
  wire signed [PROD_W-1:0] xq_prod = pp_sum(s4_xq_hi, s4_xq_lo);
  wire signed [PROD_W-1:0] yi_prod = pp_sum(s4_yi_hi, s4_yi_lo);
  wire signed [PROD_W-1:0] yq_prod = pp_sum(s4_yq_hi, s4_yq_lo);

  always @(posedge clk) begin
    s1_zxi   <= slot_zxi;
    s1_zxq   <= slot_zxq;
    s1_zyi   <= slot_zyi;
    s1_zyq   <= slot_zyq;

    s2_zxi   <= s1_zxi;
    s2_zxq   <= s1_zxq;
    s2_zyi   <= s1_zyi;
    s2_zyq   <= s1_zyq;
    s2_xpow  <= xpow;
    s2_ypow  <= ypow;

    s3_zxi   <= s2_zxi;
    s3_zxq   <= s2_zxq;
    s3_zyi   <= s2_zyi;
    s3_zyq   <= s2_zyq;
    s3_xdist <= xdist;
    s3_ydist <= ydist;

    s4_xi_lo <= xi_lo;
    s4_xi_hi <= xi_hi;
    s4_xq_lo <= xq_lo;
    s4_xq_hi <= xq_hi;
    s4_yi_lo <= yi_lo;
    s4_yi_hi <= yi_hi;
    s4_yq_lo <= yq_lo;
    s4_yq_hi <= yq_hi;

    s5_exi   <= err_round(xi_prod);
    s5_exq   <= err_round(xq_prod);
    s5_eyi   <= err_round(yi_prod);
    s5_eyq   <= err_round(yq_prod);
  end

  // Square the power for the amplitude loop
  wire [Q_W-1:0] xq = s2_xpow[POW_W-1:POW_W-Q_W];
  wire [Q_W-1:0] yq = s2_ypow[POW_W-1:POW_W-Q_W];

  always @(posedge clk) begin
    slot_xq_s3    <= xq;
    slot_xq_sq_s3 <= xq * xq;
    slot_yq_s3    <= yq;
    slot_yq_sq_s3 <= yq * yq;
  end

  assign slot_exi = s5_exi;
  assign slot_exq = s5_exq;
  assign slot_eyi = s5_eyi;
  assign slot_eyq = s5_eyq;


endmodule
