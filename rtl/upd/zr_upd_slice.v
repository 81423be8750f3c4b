// Tap update of one filter

module zr_upd_slice (
    clk,
    rst_n,
    err_re,
    err_im,
    win_re,
    win_im,
    alt_re,
    alt_im,
    slot_alt,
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

  localparam integer WIN_BUS_W = ZR_WIN_SMPS * ZR_SMP_W;
  localparam integer ERR_BUS_W = ZR_UPD_LANES * ZR_ERR_W;
  localparam integer SLICE_W = ZR_NTAPS * ZR_COEF_W;
  localparam integer SHIFT_W = 5;
  localparam integer CENTRE = (ZR_NTAPS - 1) / 2;
  localparam integer DIAGONAL = ((FILT == ZR_FILT_XX) || (FILT == ZR_FILT_YY)) ? 1 : 0;

  input wire clk;
  input wire rst_n;
  input wire [ERR_BUS_W-1:0] err_re;
  input wire [ERR_BUS_W-1:0] err_im;
  input wire [WIN_BUS_W-1:0] win_re;
  input wire [WIN_BUS_W-1:0] win_im;
  input wire [WIN_BUS_W-1:0] alt_re;
  input wire [WIN_BUS_W-1:0] alt_im;
  input wire [ZR_UPD_LANES-1:0] slot_alt;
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

  // Lane of update slot i, i (L - 1) / (U - 1) rounded to nearest
  function automatic integer slot_lane;
    input integer slot;
    begin
      slot_lane = (2 * slot * (ZR_LANES - 1) + ZR_UPD_LANES - 1) / (2 * (ZR_UPD_LANES - 1));
    end
  endfunction

  genvar tap;
  genvar slot;

  generate
    for (tap = 0; tap < ZR_NTAPS; tap = tap + 1) begin : g_tap
      localparam integer COEF = ZR_NTAPS * FILT + tap;
      localparam integer BW = {28'd0, ZR_TAP_BW[4*COEF+:4]};
      localparam integer D = {28'd0, ZR_TAP_D[4*COEF+:4]};

      wire [ZR_UPD_LANES*ZR_SMP_W-1:0] smp_re;
      wire [ZR_UPD_LANES*ZR_SMP_W-1:0] smp_im;

      // Pick window sample 2 lane + 20 - n for each slot
      for (slot = 0; slot < ZR_UPD_LANES; slot = slot + 1) begin : g_smp
        localparam integer WIN = 2 * slot_lane(slot) + ZR_NTAPS - 1 - tap;

        assign smp_re[ZR_SMP_W*slot+:ZR_SMP_W] = slot_alt[slot] ?
            alt_re[ZR_SMP_W*WIN+:ZR_SMP_W] : win_re[ZR_SMP_W*WIN+:ZR_SMP_W];
        assign smp_im[ZR_SMP_W*slot+:ZR_SMP_W] = slot_alt[slot] ?
            alt_im[ZR_SMP_W*WIN+:ZR_SMP_W] : win_im[ZR_SMP_W*WIN+:ZR_SMP_W];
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
