// Monitor

module zr_mon (
    clk,
    rst_n,
    csr_sb,
    fe_pow,
    fe_sb,
    tr_fine,
    tr_sat,
    tr_sb,
    mimo_xi,
    mimo_xq,
    mimo_yi,
    mimo_yq,
    mimo_sb,
    cpr_xi,
    cpr_xq,
    cpr_yi,
    cpr_yq,
    cpr_sb,
    cpr_slip_cnt,
    csr_fmt,
    csr_mon_blk,
    csr_mon_los_en,
    csr_mon_sing_en,
    csr_mon_lock_n,
    csr_mon_unlock_n,
    csr_mon_los_lo,
    csr_mon_los_hi,
    csr_mon_los_on,
    csr_mon_los_off,
    csr_mon_eq_thr,
    csr_mon_slip_max,
    csr_mon_tr_thr,
    csr_mon_sing_thr,
    csr_mon_sing_hold,
    csr_mon_llr_gain,
    mon_llr_scale,
    mon_llr_scale_cmt,
    mon_los,
    mon_sing_req,
    mon_snr_x,
    mon_snr_y,
    mon_err_pow_x,
    mon_err_pow_y,
    mon_sig_pow_x,
    mon_sig_pow_y,
    mon_tr_act,
    mon_blk_slips,
    mon_snr_seq,
    mon_eq_lock,
    mon_car_lock,
    mon_tim_lock,
    mon_sing_hold,
    mon_snr_stb
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer SYM_BUS_W = ZR_LANES * ZR_SMP_W;
  localparam integer FINE_W = 16;
  localparam integer ACT_W = 16;

  input wire clk;
  input wire rst_n;
  input wire [ZR_SB_W-1:0] csr_sb;
  input wire [ZR_POW_W-1:0] fe_pow;
  input wire [ZR_SB_W-1:0] fe_sb;
  input wire [FINE_W-1:0] tr_fine;
  input wire tr_sat;
  input wire [ZR_SB_W-1:0] tr_sb;
  input wire [SYM_BUS_W-1:0] mimo_xi;
  input wire [SYM_BUS_W-1:0] mimo_xq;
  input wire [SYM_BUS_W-1:0] mimo_yi;
  input wire [SYM_BUS_W-1:0] mimo_yq;
  input wire [ZR_SB_W-1:0] mimo_sb;
  input wire [SYM_BUS_W-1:0] cpr_xi;
  input wire [SYM_BUS_W-1:0] cpr_xq;
  input wire [SYM_BUS_W-1:0] cpr_yi;
  input wire [SYM_BUS_W-1:0] cpr_yq;
  input wire [ZR_SB_W-1:0] cpr_sb;
  input wire [7:0] cpr_slip_cnt;
  input wire csr_fmt;
  input wire [ZR_MON_BLK_W-1:0] csr_mon_blk;
  input wire csr_mon_los_en;
  input wire csr_mon_sing_en;
  input wire [ZR_MON_CNT_W-1:0] csr_mon_lock_n;
  input wire [ZR_MON_CNT_W-1:0] csr_mon_unlock_n;
  input wire [ZR_MON_THR_W-1:0] csr_mon_los_lo;
  input wire [ZR_MON_THR_W-1:0] csr_mon_los_hi;
  input wire [ZR_MON_BEATS_W-1:0] csr_mon_los_on;
  input wire [ZR_MON_BEATS_W-1:0] csr_mon_los_off;
  input wire [ZR_MON_RATIO_W-1:0] csr_mon_eq_thr;
  input wire [ZR_MON_RATIO_W-1:0] csr_mon_slip_max;
  input wire [ZR_MON_THR_W-1:0] csr_mon_tr_thr;
  input wire [ZR_MON_RATIO_W-1:0] csr_mon_sing_thr;
  input wire [ZR_MON_BEATS_W-1:0] csr_mon_sing_hold;
  input wire [ZR_MON_RATIO_W-1:0] csr_mon_llr_gain;
  output wire [ZR_LLR_SCALE_W-1:0] mon_llr_scale;
  output wire [ZR_LLR_SCALE_W-1:0] mon_llr_scale_cmt;
  output wire mon_los;
  output wire mon_sing_req;
  output wire [ZR_MON_SNR_W-1:0] mon_snr_x;
  output wire [ZR_MON_SNR_W-1:0] mon_snr_y;
  output wire [ZR_MON_POW_W-1:0] mon_err_pow_x;
  output wire [ZR_MON_POW_W-1:0] mon_err_pow_y;
  output wire [ZR_MON_POW_W-1:0] mon_sig_pow_x;
  output wire [ZR_MON_POW_W-1:0] mon_sig_pow_y;
  output wire [ACT_W-1:0] mon_tr_act;
  output wire [ACT_W-1:0] mon_blk_slips;
  output wire [ZR_MON_SNR_W-1:0] mon_snr_seq;
  output wire mon_eq_lock;
  output wire mon_car_lock;
  output wire mon_tim_lock;
  output wire mon_sing_hold;
  output wire mon_snr_stb;

  // Active settings
  reg     [  ZR_MON_BLK_W-1:0] act_blk_q;
  reg                          act_los_en_q;
  reg                          act_sing_en_q;
  reg     [  ZR_MON_CNT_W-1:0] act_lock_n_q;
  reg     [  ZR_MON_CNT_W-1:0] act_unlock_n_q;
  reg     [  ZR_MON_THR_W-1:0] act_los_lo_q;
  reg     [  ZR_MON_THR_W-1:0] act_los_hi_q;
  reg     [ZR_MON_BEATS_W-1:0] act_los_on_q;
  reg     [ZR_MON_BEATS_W-1:0] act_los_off_q;
  reg     [ZR_MON_RATIO_W-1:0] act_eq_thr_q;
  reg     [ZR_MON_RATIO_W-1:0] act_slip_max_q;
  reg     [  ZR_MON_THR_W-1:0] act_tr_thr_q;
  reg     [ZR_MON_RATIO_W-1:0] act_sing_thr_q;
  reg     [ZR_MON_BEATS_W-1:0] act_sing_hold_q;
  reg     [ZR_MON_RATIO_W-1:0] act_llr_gain_q;
  wire                         load;

  // Symbol format per lane
  reg                          active_fmt_q;
  reg     [      ZR_LANES-1:0] lane_fmt;
  wire    [      ZR_OFF_W-1:0] cmt_off;
  integer                      j;

  // Take the settings when the commit marker passes cpr_sb
  assign load = cpr_sb[ZR_SB_VLD] && cpr_sb[ZR_SB_CMT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_blk_q       <= ZR_RST_MON_BLK[ZR_MON_BLK_W-1:0];
      act_los_en_q    <= ZR_RST_MON_LOS_EN[0];
      act_sing_en_q   <= ZR_RST_MON_SING_EN[0];
      act_lock_n_q    <= ZR_RST_MON_LOCK_N[ZR_MON_CNT_W-1:0];
      act_unlock_n_q  <= ZR_RST_MON_UNLOCK_N[ZR_MON_CNT_W-1:0];
      act_los_lo_q    <= ZR_RST_MON_LOS_LO[ZR_MON_THR_W-1:0];
      act_los_hi_q    <= ZR_RST_MON_LOS_HI[ZR_MON_THR_W-1:0];
      act_los_on_q    <= ZR_RST_MON_LOS_ON[ZR_MON_BEATS_W-1:0];
      act_los_off_q   <= ZR_RST_MON_LOS_OFF[ZR_MON_BEATS_W-1:0];
      act_eq_thr_q    <= ZR_RST_MON_EQ_THR[ZR_MON_RATIO_W-1:0];
      act_slip_max_q  <= ZR_RST_MON_SLIP_MAX[ZR_MON_RATIO_W-1:0];
      act_tr_thr_q    <= ZR_RST_MON_TR_THR[ZR_MON_THR_W-1:0];
      act_sing_thr_q  <= ZR_RST_MON_SING_THR[ZR_MON_RATIO_W-1:0];
      act_sing_hold_q <= ZR_RST_MON_SING_HOLD[ZR_MON_BEATS_W-1:0];
      act_llr_gain_q  <= ZR_RST_MON_LLR_GAIN[ZR_MON_RATIO_W-1:0];
    end else if (load) begin
      act_blk_q       <= csr_mon_blk;
      act_los_en_q    <= csr_mon_los_en;
      act_sing_en_q   <= csr_mon_sing_en;
      act_lock_n_q    <= csr_mon_lock_n;
      act_unlock_n_q  <= csr_mon_unlock_n;
      act_los_lo_q    <= csr_mon_los_lo;
      act_los_hi_q    <= csr_mon_los_hi;
      act_los_on_q    <= csr_mon_los_on;
      act_los_off_q   <= csr_mon_los_off;
      act_eq_thr_q    <= csr_mon_eq_thr;
      act_slip_max_q  <= csr_mon_slip_max;
      act_tr_thr_q    <= csr_mon_tr_thr;
      act_sing_thr_q  <= csr_mon_sing_thr;
      act_sing_hold_q <= csr_mon_sing_hold;
      act_llr_gain_q  <= csr_mon_llr_gain;
    end
  end

  // Select the format per lane on the commit beat, as zr_dmap does
  assign cmt_off = cpr_sb[ZR_SB_OFF_LSB+:ZR_OFF_W];

  always @* begin
    for (j = 0; j < ZR_LANES; j = j + 1) begin
      if (cpr_sb[ZR_SB_CMT] && (j >= cmt_off)) begin
        lane_fmt[j] = csr_fmt;
      end else begin
        lane_fmt[j] = active_fmt_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_fmt_q <= ZR_RST_FMT[0];
    end else if (cpr_sb[ZR_SB_CMT]) begin
      active_fmt_q <= csr_fmt;
    end
  end

  // Loss of signal
  zr_mon_los u_los (
      .clk    (clk),
      .rst_n  (rst_n),
      .fe_pow (fe_pow),
      .fe_sb  (fe_sb),
      .los_en (act_los_en_q),
      .los_lo (act_los_lo_q),
      .los_hi (act_los_hi_q),
      .los_on (act_los_on_q),
      .los_off(act_los_off_q),
      .mon_los(mon_los)
  );

  // Timing lock
  zr_mon_tim u_tim (
      .clk         (clk),
      .rst_n       (rst_n),
      .tr_fine     (tr_fine),
      .tr_sat      (tr_sat),
      .tr_sb       (tr_sb),
      .blk         (act_blk_q),
      .tr_thr      (act_tr_thr_q),
      .lock_n      (act_lock_n_q),
      .unlock_n    (act_unlock_n_q),
      .mon_tr_act  (mon_tr_act),
      .mon_tim_lock(mon_tim_lock)
  );

  // Polarization singularity
  zr_mon_sing u_sing (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_sb       (csr_sb),
      .mimo_xi      (mimo_xi),
      .mimo_xq      (mimo_xq),
      .mimo_yi      (mimo_yi),
      .mimo_yq      (mimo_yq),
      .mimo_sb      (mimo_sb),
      .blk          (act_blk_q),
      .sing_en      (act_sing_en_q),
      .sing_thr     (act_sing_thr_q),
      .sing_hold    (act_sing_hold_q),
      .mon_sing_req (mon_sing_req),
      .mon_sing_hold(mon_sing_hold)
  );

  // SNR, LLR scale, equalizer and carrier lock
  zr_mon_snr u_snr (
      .clk              (clk),
      .rst_n            (rst_n),
      .cpr_xi           (cpr_xi),
      .cpr_xq           (cpr_xq),
      .cpr_yi           (cpr_yi),
      .cpr_yq           (cpr_yq),
      .cpr_sb           (cpr_sb),
      .cpr_slip_cnt     (cpr_slip_cnt),
      .lane_fmt         (lane_fmt),
      .blk              (act_blk_q),
      .eq_thr           (act_eq_thr_q),
      .slip_max         (act_slip_max_q),
      .llr_gain         (act_llr_gain_q),
      .llr_gain_cmt     (csr_mon_llr_gain),
      .gain_load        (load),
      .lock_n           (act_lock_n_q),
      .unlock_n         (act_unlock_n_q),
      .mon_llr_scale    (mon_llr_scale),
      .mon_llr_scale_cmt(mon_llr_scale_cmt),
      .mon_snr_x        (mon_snr_x),
      .mon_snr_y        (mon_snr_y),
      .mon_err_pow_x    (mon_err_pow_x),
      .mon_err_pow_y    (mon_err_pow_y),
      .mon_sig_pow_x    (mon_sig_pow_x),
      .mon_sig_pow_y    (mon_sig_pow_y),
      .mon_blk_slips    (mon_blk_slips),
      .mon_snr_seq      (mon_snr_seq),
      .mon_snr_stb      (mon_snr_stb),
      .mon_eq_lock      (mon_eq_lock),
      .mon_car_lock     (mon_car_lock)
  );

endmodule
