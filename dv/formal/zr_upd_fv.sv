// Snapshot proof top, whole tap unit

module zr_upd_fv (
    clk,
    rst_n,
    csr_sb,
    win_xi,
    win_xq,
    win_yi,
    win_yq,
    win_sb,
    err_xi,
    err_xq,
    err_yi,
    err_yq,
    err_sb,
    err_ep,
    csr_upd_msel,
    csr_upd_step,
    csr_upd_freeze,
    csr_upd_leak,
    csr_upd_spike,
    csr_snap,
    csr_tap_addr,
    csr_tap_we,
    csr_tap_wdata,
    mon_sing_req
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"
  `include "zr_taps.vh"

  localparam int WIN_BUS_W = ZR_WIN_SMPS * ZR_SMP_W;
  localparam int ERR_BUS_W = ZR_UPD_LANES * ZR_ERR_W;
  localparam int EP_BUS_W = ZR_UPD_LANES * ZR_EPOCH_W;
  localparam int ADDR_W = 7;

  input logic clk;
  input logic rst_n;
  input logic [ZR_SB_W-1:0] csr_sb;
  input logic [WIN_BUS_W-1:0] win_xi;
  input logic [WIN_BUS_W-1:0] win_xq;
  input logic [WIN_BUS_W-1:0] win_yi;
  input logic [WIN_BUS_W-1:0] win_yq;
  input logic [ZR_SB_W-1:0] win_sb;
  input logic [ERR_BUS_W-1:0] err_xi;
  input logic [ERR_BUS_W-1:0] err_xq;
  input logic [ERR_BUS_W-1:0] err_yi;
  input logic [ERR_BUS_W-1:0] err_yq;
  input logic [ZR_SB_W-1:0] err_sb;
  input logic [EP_BUS_W-1:0] err_ep;
  input logic [ZR_MSEL_W-1:0] csr_upd_msel;
  input logic [ZR_STEP_W-1:0] csr_upd_step;
  input logic [ZR_NFILT-1:0] csr_upd_freeze;
  input logic [ZR_LEAK_W-1:0] csr_upd_leak;
  input logic [ZR_TAP_W-1:0] csr_upd_spike;
  input logic csr_snap;
  input logic [ADDR_W-1:0] csr_tap_addr;
  input logic csr_tap_we;
  input logic [ZR_COEF_W-1:0] csr_tap_wdata;
  input logic mon_sing_req;

  wire [ZR_TAPBUS_W-1:0] upd_taps;
  wire [ZR_EPOCH_W-1:0] upd_taps_ep;
  wire upd_taps_pre;
  wire [ZR_OFF_W-1:0] upd_taps_off;
  wire [ZR_COEF_W-1:0] upd_tap_rdata;
  wire [15:0] upd_snap_seq;
  wire [ZR_EPOCH_W-1:0] upd_epoch;
  wire [7:0] upd_sat_cnt;

  // Start in reset
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) begin
      m_reset : assume (!rst_n);
    end
  end

  zr_upd u_upd (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr_sb        (csr_sb),
      .win_xi        (win_xi),
      .win_xq        (win_xq),
      .win_yi        (win_yi),
      .win_yq        (win_yq),
      .win_sb        (win_sb),
      .err_xi        (err_xi),
      .err_xq        (err_xq),
      .err_yi        (err_yi),
      .err_yq        (err_yq),
      .err_sb        (err_sb),
      .err_ep        (err_ep),
      .csr_upd_msel  (csr_upd_msel),
      .csr_upd_step  (csr_upd_step),
      .csr_upd_freeze(csr_upd_freeze),
      .csr_upd_leak  (csr_upd_leak),
      .csr_upd_spike (csr_upd_spike),
      .csr_snap      (csr_snap),
      .csr_tap_addr  (csr_tap_addr),
      .csr_tap_we    (csr_tap_we),
      .csr_tap_wdata (csr_tap_wdata),
      .upd_taps      (upd_taps),
      .upd_taps_ep   (upd_taps_ep),
      .upd_taps_pre  (upd_taps_pre),
      .upd_taps_off  (upd_taps_off),
      .upd_tap_rdata (upd_tap_rdata),
      .upd_snap_seq  (upd_snap_seq),
      .upd_epoch     (upd_epoch),
      .upd_sat_cnt   (upd_sat_cnt),
      .mon_sing_req  (mon_sing_req),
      .upd_reinit_busy(),
      .upd_reinit_done(),
      .upd_reinit_sat()
  );

  zr_upd_snap_prop u_prop (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_snap     (csr_snap),
      .csr_tap_addr (csr_tap_addr),
      .taps         (upd_taps),
      .upd_tap_rdata(upd_tap_rdata),
      .upd_snap_seq (upd_snap_seq)
  );

  // Tie the stored snapshot to the shadow copy so that induction closes
  for (genvar c = 0; c < ZR_NCOEF; c++) begin : g_lemma
    localparam int W = 1 + int'(ZR_TAP_BW[4*c+:4]) - int'(ZR_TAP_D[4*c+:4]);

    wire [ZR_TAP_W-1:0] shadow_re = u_prop.shadow[ZR_COEF_W*c+:ZR_TAP_W];
    wire [ZR_TAP_W-1:0] shadow_im = u_prop.shadow[ZR_COEF_W*c+ZR_TAP_W+:ZR_TAP_W];

    always_comb begin
      if (rst_n) begin
        l_snap_re : assert (u_upd.u_host.g_coef[c].snap_re == shadow_re[W-1:0]);
        l_snap_im : assert (u_upd.u_host.g_coef[c].snap_im == shadow_im[W-1:0]);
        l_shadow_re :
        assert ((shadow_re[ZR_TAP_W-1:W-1] == '0) || (shadow_re[ZR_TAP_W-1:W-1] == '1));
        l_shadow_im :
        assert ((shadow_im[ZR_TAP_W-1:W-1] == '0) || (shadow_im[ZR_TAP_W-1:W-1] == '1));
      end
    end
  end

endmodule
