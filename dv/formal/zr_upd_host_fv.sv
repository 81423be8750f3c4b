// Snapshot proof top, host part

module zr_upd_host_fv (
    clk,
    rst_n,
    csr_snap,
    csr_tap_addr,
    csr_tap_we,
    csr_tap_wdata,
    taps
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"
  `include "zr_taps.vh"

  localparam int ADDR_W = 7;

  input logic clk;
  input logic rst_n;
  input logic csr_snap;
  input logic [ADDR_W-1:0] csr_tap_addr;
  input logic csr_tap_we;
  input logic [ZR_COEF_W-1:0] csr_tap_wdata;
  input logic [ZR_TAPBUS_W-1:0] taps;

  wire [ZR_TAPBUS_W-1:0] pre_taps;
  wire [1:0] host_sat;
  wire [ZR_COEF_W-1:0] upd_tap_rdata;
  wire [15:0] upd_snap_seq;

  // Start in reset
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) begin
      m_reset : assume (!rst_n);
    end
  end

  // Free taps, sign-extended from their stored width as the tap register drives them
  for (genvar c = 0; c < ZR_NCOEF; c++) begin : g_width
    localparam int W = 1 + int'(ZR_TAP_BW[4*c+:4]) - int'(ZR_TAP_D[4*c+:4]);

    for (genvar part = 0; part < 2; part++) begin : g_part
      wire [ZR_TAP_W-1:0] value = taps[ZR_COEF_W*c+ZR_TAP_W*part+:ZR_TAP_W];

      always_comb begin
        m_stored_width : assume ((value[ZR_TAP_W-1:W-1] == '0) || (value[ZR_TAP_W-1:W-1] == '1));
      end
    end
  end

  // Tie the stored snapshot to the shadow copy so that induction closes
  for (genvar c = 0; c < ZR_NCOEF; c++) begin : g_lemma
    localparam int W = 1 + int'(ZR_TAP_BW[4*c+:4]) - int'(ZR_TAP_D[4*c+:4]);

    wire [ZR_TAP_W-1:0] shadow_re = u_prop.shadow[ZR_COEF_W*c+:ZR_TAP_W];
    wire [ZR_TAP_W-1:0] shadow_im = u_prop.shadow[ZR_COEF_W*c+ZR_TAP_W+:ZR_TAP_W];

    always_comb begin
      if (rst_n) begin
        l_snap_re : assert (u_host.g_coef[c].snap_re == shadow_re[W-1:0]);
        l_snap_im : assert (u_host.g_coef[c].snap_im == shadow_im[W-1:0]);
        l_shadow_re :
        assert ((shadow_re[ZR_TAP_W-1:W-1] == '0) || (shadow_re[ZR_TAP_W-1:W-1] == '1));
        l_shadow_im :
        assert ((shadow_im[ZR_TAP_W-1:W-1] == '0) || (shadow_im[ZR_TAP_W-1:W-1] == '1));
      end
    end
  end

  zr_upd_host u_host (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_snap     (csr_snap),
      .csr_tap_addr (csr_tap_addr),
      .csr_tap_we   (csr_tap_we),
      .csr_tap_wdata(csr_tap_wdata),
      .taps         (taps),
      .pre_taps     (pre_taps),
      .host_sat     (host_sat),
      .upd_tap_rdata(upd_tap_rdata),
      .upd_snap_seq (upd_snap_seq)
  );

  zr_upd_snap_prop u_prop (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_snap     (csr_snap),
      .csr_tap_addr (csr_tap_addr),
      .taps         (taps),
      .upd_tap_rdata(upd_tap_rdata),
      .upd_snap_seq (upd_snap_seq)
  );

endmodule
