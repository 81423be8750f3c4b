// zr_foe, zr_cpr and zr_dmap in a chain

module zr_back_chain (
    clk,
    rst_n,
    mimo_xi,
    mimo_xq,
    mimo_yi,
    mimo_yq,
    mimo_sb,
    csr_fmt,
    csr_foe_en,
    csr_foe_avg,
    csr_foe_alpha,
    csr_cpr_en,
    csr_slip_thr,
    csr_llr_scale,
    foe_freq,
    cpr_slip_cnt,
    cpr_slip_idx,
    fec_vld,
    fec_idx,
    fec_x_hard,
    fec_x_llr,
    fec_y_hard,
    fec_y_llr,
    dmap_sb
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer SYM_BUS_W = ZR_LANES * ZR_SMP_W;

  input wire clk;
  input wire rst_n;
  input wire [SYM_BUS_W-1:0] mimo_xi;
  input wire [SYM_BUS_W-1:0] mimo_xq;
  input wire [SYM_BUS_W-1:0] mimo_yi;
  input wire [SYM_BUS_W-1:0] mimo_yq;
  input wire [ZR_SB_W-1:0] mimo_sb;
  input wire csr_fmt;
  input wire csr_foe_en;
  input wire [ZR_FOE_AVG_W-1:0] csr_foe_avg;
  input wire [ZR_FOE_ALPHA_W-1:0] csr_foe_alpha;
  input wire csr_cpr_en;
  input wire [ZR_SLIP_THR_W-1:0] csr_slip_thr;
  input wire [ZR_LLR_SCALE_W-1:0] csr_llr_scale;
  output wire [ZR_FOE_FREQ_W-1:0] foe_freq;
  output wire [7:0] cpr_slip_cnt;
  output wire [ZR_IDX_W-1:0] cpr_slip_idx;
  output wire fec_vld;
  output wire [ZR_IDX_W-1:0] fec_idx;
  output wire [ZR_LANES*ZR_HARD_W-1:0] fec_x_hard;
  output wire [ZR_LANES*4*ZR_LLR_W-1:0] fec_x_llr;
  output wire [ZR_LANES*ZR_HARD_W-1:0] fec_y_hard;
  output wire [ZR_LANES*4*ZR_LLR_W-1:0] fec_y_llr;
  output wire [ZR_SB_W-1:0] dmap_sb;

  wire [SYM_BUS_W-1:0] foe_xi;
  wire [SYM_BUS_W-1:0] foe_xq;
  wire [SYM_BUS_W-1:0] foe_yi;
  wire [SYM_BUS_W-1:0] foe_yq;
  wire [  ZR_SB_W-1:0] foe_sb;
  wire [SYM_BUS_W-1:0] cpr_xi;
  wire [SYM_BUS_W-1:0] cpr_xq;
  wire [SYM_BUS_W-1:0] cpr_yi;
  wire [SYM_BUS_W-1:0] cpr_yq;
  wire [  ZR_SB_W-1:0] cpr_sb;

  zr_foe u_foe (
      .clk          (clk),
      .rst_n        (rst_n),
      .mimo_xi      (mimo_xi),
      .mimo_xq      (mimo_xq),
      .mimo_yi      (mimo_yi),
      .mimo_yq      (mimo_yq),
      .mimo_sb      (mimo_sb),
      .err_sb       ({ZR_SB_W{1'b0}}),
      .err_rde      (1'b0),
      .csr_foe_en   (csr_foe_en),
      .csr_foe_avg  (csr_foe_avg),
      .csr_foe_alpha(csr_foe_alpha),
      .csr_fmt      (csr_fmt),
      .foe_xi       (foe_xi),
      .foe_xq       (foe_xq),
      .foe_yi       (foe_yi),
      .foe_yq       (foe_yq),
      .foe_sb       (foe_sb),
      .foe_freq     (foe_freq)
  );

  zr_cpr u_cpr (
      .clk         (clk),
      .rst_n       (rst_n),
      .foe_xi      (foe_xi),
      .foe_xq      (foe_xq),
      .foe_yi      (foe_yi),
      .foe_yq      (foe_yq),
      .foe_sb      (foe_sb),
      .csr_fmt     (csr_fmt),
      .csr_cpr_en  (csr_cpr_en),
      .csr_slip_thr(csr_slip_thr),
      .cpr_xi      (cpr_xi),
      .cpr_xq      (cpr_xq),
      .cpr_yi      (cpr_yi),
      .cpr_yq      (cpr_yq),
      .cpr_sb      (cpr_sb),
      .cpr_slip_cnt(cpr_slip_cnt),
      .cpr_slip_idx(cpr_slip_idx)
  );

  zr_dmap u_dmap (
      .clk              (clk),
      .rst_n            (rst_n),
      .cpr_xi           (cpr_xi),
      .cpr_xq           (cpr_xq),
      .cpr_yi           (cpr_yi),
      .cpr_yq           (cpr_yq),
      .cpr_sb           (cpr_sb),
      .csr_fmt          (csr_fmt),
      .csr_llr_scale    (csr_llr_scale),
      .csr_llr_auto     (1'b0),
      .mon_llr_scale    (ZR_RST_LLR_SCALE[ZR_LLR_SCALE_W-1:0]),
      .mon_llr_scale_cmt(ZR_RST_LLR_SCALE[ZR_LLR_SCALE_W-1:0]),
      .fec_vld          (fec_vld),
      .fec_idx          (fec_idx),
      .fec_x_hard       (fec_x_hard),
      .fec_x_llr        (fec_x_llr),
      .fec_y_hard       (fec_y_hard),
      .fec_y_llr        (fec_y_llr),
      .dmap_sb          (dmap_sb)
  );

endmodule
