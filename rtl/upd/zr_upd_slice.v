// Tap update of one filter

module zr_upd_slice (
    clk,
    rst_n,
    err_re,
    err_im,
    slot_re,
    slot_im,
    sum_a_en,
    sum_b_en,
    shift_a,
    shift_b,
    leak,
    upd_en,
    load_en,
    load_taps,
    taps,
    sat
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"
  `include "zr_taps.vh"

  parameter integer FILT = ZR_FILT_XX;

  localparam integer SLOT_W = ZR_NTAPS * ZR_SMP_W;
  localparam integer SLOT_BUS_W = ZR_UPD_LANES * SLOT_W;
  localparam integer ERR_BUS_W = ZR_UPD_LANES * ZR_ERR_W;
  localparam integer SLICE_W = ZR_NTAPS * ZR_COEF_W;
  localparam integer SHIFT_W = 5;
  localparam integer CENTRE = (ZR_NTAPS - 1) / 2;
  localparam integer DIAGONAL = ((FILT == ZR_FILT_XX) || (FILT == ZR_FILT_YY)) ? 1 : 0;

  input wire clk;
  input wire rst_n;
  input wire [ERR_BUS_W-1:0] err_re;
  input wire [ERR_BUS_W-1:0] err_im;
  input wire [SLOT_BUS_W-1:0] slot_re;
  input wire [SLOT_BUS_W-1:0] slot_im;
  input wire [ZR_UPD_LANES-1:0] sum_a_en;
  input wire [ZR_UPD_LANES-1:0] sum_b_en;
  input wire [SHIFT_W-1:0] shift_a;
  input wire [SHIFT_W-1:0] shift_b;
  input wire [ZR_LEAK_W-1:0] leak;
  input wire upd_en;
  input wire load_en;
  input wire [SLICE_W-1:0] load_taps;
  output wire [SLICE_W-1:0] taps;
  output wire [2*ZR_NTAPS-1:0] sat;

  genvar tap;
  genvar slot;

  generate
    for (tap = 0; tap < ZR_NTAPS; tap = tap + 1) begin : g_tap
      localparam integer COEF = ZR_NTAPS * FILT + tap;
      localparam integer BW = {28'd0, ZR_TAP_BW[4*COEF+:4]};
      localparam integer D = {28'd0, ZR_TAP_D[4*COEF+:4]};

      wire [ZR_UPD_LANES*ZR_SMP_W-1:0] smp_re;
      wire [ZR_UPD_LANES*ZR_SMP_W-1:0] smp_im;

      // Pick sample 20 - n of the window of each slot
      for (slot = 0; slot < ZR_UPD_LANES; slot = slot + 1) begin : g_smp
        localparam integer ELEM = SLOT_W * slot + ZR_SMP_W * (ZR_NTAPS - 1 - tap);

        assign smp_re[ZR_SMP_W*slot+:ZR_SMP_W] = slot_re[ELEM+:ZR_SMP_W];
        assign smp_im[ZR_SMP_W*slot+:ZR_SMP_W] = slot_im[ELEM+:ZR_SMP_W];
      end

      zr_upd_coef #(
          .BW   (BW),
          .D    (D),
          .SPIKE(((DIAGONAL != 0) && (tap == CENTRE)) ? 1 : 0)
      ) u_coef (
          .clk     (clk),
          .rst_n   (rst_n),
          .err_re  (err_re),
          .err_im  (err_im),
          .smp_re  (smp_re),
          .smp_im  (smp_im),
          .sum_a_en(sum_a_en),
          .sum_b_en(sum_b_en),
          .shift_a (shift_a),
          .shift_b (shift_b),
          .leak    (leak),
          .upd_en  (upd_en),
          .load_en (load_en),
          .load_re (load_taps[ZR_COEF_W*tap+:ZR_TAP_W]),
          .load_im (load_taps[ZR_COEF_W*tap+ZR_TAP_W+:ZR_TAP_W]),
          .tap_re  (taps[ZR_COEF_W*tap+:ZR_TAP_W]),
          .tap_im  (taps[ZR_COEF_W*tap+ZR_TAP_W+:ZR_TAP_W]),
          .sat     (sat[2*tap+:2])
      );
    end
  endgenerate

endmodule
