// Tap preload and snapshot

module zr_upd_host (
    clk,
    rst_n,
    csr_snap,
    csr_tap_addr,
    csr_tap_we,
    csr_tap_wdata,
    taps,
    pre_taps,
    host_sat,
    upd_tap_rdata,
    upd_snap_seq
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"
  `include "zr_taps.vh"

  localparam integer ADDR_W = 7;
  localparam integer SEQ_W = 16;
  localparam [ADDR_W-1:0] ADDR_END = ZR_NCOEF[ADDR_W-1:0];
  localparam [3:0] FRAC = ZR_TAP_FRAC[3:0];
  localparam integer LIM_W = ZR_TAP_W + 1;

  input wire clk;
  input wire rst_n;
  input wire csr_snap;
  input wire [ADDR_W-1:0] csr_tap_addr;
  input wire csr_tap_we;
  input wire [ZR_COEF_W-1:0] csr_tap_wdata;
  // Taps are sign-extended and always fit the stored width.
  // verilator lint_off UNUSEDSIGNAL
  input wire [ZR_TAPBUS_W-1:0] taps;
  // verilator lint_on UNUSEDSIGNAL
  output wire [ZR_TAPBUS_W-1:0] pre_taps;
  output reg [1:0] host_sat;
  output wire [ZR_COEF_W-1:0] upd_tap_rdata;
  output reg [SEQ_W-1:0] upd_snap_seq;

  // Look up the widths of the addressed coefficient
  wire addr_ok = csr_tap_addr < ADDR_END;
  wire [ADDR_W-1:0] addr_sel = addr_ok ? csr_tap_addr : {ADDR_W{1'b0}};
  wire [3:0] addr_bw = ZR_TAP_BW[4*addr_sel+:4];
  wire [3:0] addr_d = ZR_TAP_D[4*addr_sel+:4];
  wire [3:0] addr_int = addr_bw - addr_d;
  wire write = csr_tap_we & addr_ok;

  // Round the host value to the tap LSB
  wire signed [ZR_TAP_W-1:0] wr_re_rnd;
  wire signed [ZR_TAP_W-1:0] wr_im_rnd;

  zr_upd_rsym #(
      .VALUE_W(ZR_TAP_W),
      .SHIFT_W(4)
  ) u_wr_re (
      .value (csr_tap_wdata[ZR_TAP_W-1:0]),
      .shift (FRAC - addr_bw),
      .result(wr_re_rnd)
  );

  zr_upd_rsym #(
      .VALUE_W(ZR_TAP_W),
      .SHIFT_W(4)
  ) u_wr_im (
      .value (csr_tap_wdata[ZR_COEF_W-1:ZR_TAP_W]),
      .shift (FRAC - addr_bw),
      .result(wr_im_rnd)
  );

  // Saturate to the stored width
  wire signed [LIM_W-1:0] wr_max = ({{(LIM_W - 1) {1'b0}}, 1'b1} <<< addr_int) - 1'b1;
  wire signed [LIM_W-1:0] wr_min = -({{(LIM_W - 1) {1'b0}}, 1'b1} <<< addr_int);
  wire signed [LIM_W-1:0] wr_re_ext = {wr_re_rnd[ZR_TAP_W-1], wr_re_rnd};
  wire signed [LIM_W-1:0] wr_im_ext = {wr_im_rnd[ZR_TAP_W-1], wr_im_rnd};
  wire wr_re_hi = wr_re_ext > wr_max;
  wire wr_re_lo = wr_re_ext < wr_min;
  wire wr_im_hi = wr_im_ext > wr_max;
  wire wr_im_lo = wr_im_ext < wr_min;
  // A table whose widest coefficient is narrower than ZR_TAP_W leaves the top
  // bits of these two words unused, as the product table does.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ZR_TAP_W-1:0] wr_re = wr_re_hi ? wr_max[ZR_TAP_W-1:0] :
      wr_re_lo ? wr_min[ZR_TAP_W-1:0] : wr_re_rnd;
  wire [ZR_TAP_W-1:0] wr_im = wr_im_hi ? wr_max[ZR_TAP_W-1:0] :
      wr_im_lo ? wr_min[ZR_TAP_W-1:0] : wr_im_rnd;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read port, exact conversion to Q0.15
  wire [ZR_TAPBUS_W-1:0] snap_q15;

  assign upd_tap_rdata = addr_ok ? snap_q15[ZR_COEF_W*addr_sel+:ZR_COEF_W] : {ZR_COEF_W{1'b0}};

  genvar coef;

  generate
    for (coef = 0; coef < ZR_NCOEF; coef = coef + 1) begin : g_coef
      localparam integer BW = {28'd0, ZR_TAP_BW[4*coef+:4]};
      localparam integer D = {28'd0, ZR_TAP_D[4*coef+:4]};
      localparam integer TAP_W = 1 + BW - D;
      localparam [ADDR_W-1:0] ADDR = coef[ADDR_W-1:0];

      reg [TAP_W-1:0] pre_re;
      reg [TAP_W-1:0] pre_im;
      reg [TAP_W-1:0] snap_re;
      reg [TAP_W-1:0] snap_im;

      // Preload buffer and snapshot
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pre_re  <= {TAP_W{1'b0}};
          pre_im  <= {TAP_W{1'b0}};
          snap_re <= {TAP_W{1'b0}};
          snap_im <= {TAP_W{1'b0}};
        end else begin
          if (write && (csr_tap_addr == ADDR)) begin
            pre_re <= wr_re[TAP_W-1:0];
            pre_im <= wr_im[TAP_W-1:0];
          end
          if (csr_snap) begin
            snap_re <= taps[ZR_COEF_W*coef+:TAP_W];
            snap_im <= taps[ZR_COEF_W*coef+ZR_TAP_W+:TAP_W];
          end
        end
      end

      assign pre_taps[ZR_COEF_W*coef+:ZR_COEF_W] = {
        {(ZR_TAP_W - TAP_W) {pre_im[TAP_W-1]}},
        pre_im,
        {(ZR_TAP_W - TAP_W) {pre_re[TAP_W-1]}},
        pre_re
      };

      // Scale the snapshot back to Q0.15
      assign snap_q15[ZR_COEF_W*coef+:ZR_COEF_W] = {
        {{(ZR_TAP_W - TAP_W) {snap_im[TAP_W-1]}}, snap_im} << (ZR_TAP_FRAC - BW),
        {{(ZR_TAP_W - TAP_W) {snap_re[TAP_W-1]}}, snap_re} << (ZR_TAP_FRAC - BW)
      };
    end
  endgenerate

  // Flag host saturations and count snapshots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_sat     <= 2'b00;
      upd_snap_seq <= {SEQ_W{1'b0}};
    end else begin
      host_sat <= write ? {wr_im_hi | wr_im_lo, wr_re_hi | wr_re_lo} : 2'b00;
      if (csr_snap) begin
        upd_snap_seq <= upd_snap_seq + 1'b1;
      end
    end
  end

endmodule
