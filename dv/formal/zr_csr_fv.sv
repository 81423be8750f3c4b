// Commit atomicity proof top

module zr_csr_fv (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    upd_tap_rdata,
    upd_snap_seq,
    upd_epoch,
    upd_sat_cnt,
    fe_pow,
    fe_sb,
    tr_sat,
    tr_fine,
    err_rde,
    foe_freq,
    cpr_slip_cnt,
    cpr_slip_idx,
    fe_sat,
    mon_llr_scale,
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

  localparam int DATA_W = 32;
  localparam int WORD_W = 10;
  localparam int IDX_W = ZR_IDX_W;
  localparam int DMAP_DELAY = 4;
  localparam int INDEX_LIMIT_W = 62;
  localparam int ACT_W = 16;
  localparam int FE_SETTINGS_W = 1 + 1 + ZR_DC_SHIFT_W + 1 + 1 + ZR_GS_BLK_W + ZR_GS_STEP_W
      + ZR_GS_PWR_W + 4 * ZR_GAIN_W + 2 * ZR_SKEW_W;
  localparam int LOOP_SETTINGS_W = 1 + ZR_TR_KP_W + ZR_TR_KI_W + ZR_TR_DLY_W + ZR_TR_IVL_W
      + 2 * ZR_TR_GEAR_W + ZR_CMA_BEATS_W + 7 * ZR_R2_W + ZR_MSEL_W + ZR_STEP_W + ZR_NFILT
      + ZR_LEAK_W + ZR_TAP_W + ZR_AMP_SHIFT_W + 2 * ZR_AMP_TGT_W + ZR_RUNG_BEATS_W + ZR_STEP_W
      + 1 + ZR_FOE_AVG_W + ZR_FOE_ALPHA_W + 1 + ZR_SLIP_THR_W + ZR_LLR_SCALE_W + 1;
  localparam int MON_SETTINGS_W = ZR_MON_BLK_W + 1 + 1 + 2 * ZR_MON_CNT_W + 3 * ZR_MON_THR_W
      + 3 * ZR_MON_BEATS_W + 4 * ZR_MON_RATIO_W;
  localparam int SETTINGS_W = FE_SETTINGS_W + LOOP_SETTINGS_W + MON_SETTINGS_W;

  // Word addresses
  localparam [WORD_W-1:0] REG_CMD = 10'h004;
  localparam [WORD_W-1:0] REG_CMT_CTRL = 10'h005;
  localparam [WORD_W-1:0] REG_CMT_IDX_LO = 10'h006;
  localparam [WORD_W-1:0] REG_CMT_IDX_HI = 10'h007;
  localparam [WORD_W-1:0] TAP_FIRST = 10'h200;
  localparam [WORD_W-1:0] TAP_LAST = TAP_FIRST + WORD_W'(ZR_NCOEF - 1);

  // Command bits
  localparam int CMD_REACQ = 0;
  localparam int CMD_SNAP = 1;
  localparam int CTRL_ARM = 0;
  localparam int CTRL_CANCEL = 1;
  localparam int CTRL_NEXT = 3;

  localparam [IDX_W:0] LANES = (IDX_W + 1)'(ZR_LANES);
  localparam [IDX_W:0] LEAD = (IDX_W + 1)'(ZR_CMT_LEAD * ZR_LANES);
  localparam [IDX_W:0] SAMPLE_BACK = (IDX_W + 1)'(10 + ZR_SMP_LOOKBACK);
  localparam [IDX_W:0] FLIGHT = (IDX_W + 1)'(ZR_LAT_TOTAL * ZR_LANES);
  localparam [IDX_W:0] DUAL_FREE = (IDX_W + 1)'((ZR_LAT_TR + 3) * ZR_LANES);
  localparam int FLIGHT_W = $clog2(ZR_LAT_TOTAL + 1);

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [11:0] paddr;
  input logic [DATA_W-1:0] pwdata;
  input logic [3:0] pstrb;
  input logic [2:0] pprot;
  input logic [DATA_W-1:0] upd_tap_rdata;
  input logic [15:0] upd_snap_seq;
  input logic [ZR_EPOCH_W-1:0] upd_epoch;
  input logic [7:0] upd_sat_cnt;
  input logic [ZR_POW_W-1:0] fe_pow;
  input logic [ZR_SB_W-1:0] fe_sb;
  input logic tr_sat;
  input logic [15:0] tr_fine;
  input logic err_rde;
  input logic [ZR_FOE_FREQ_W-1:0] foe_freq;
  input logic [7:0] cpr_slip_cnt;
  input logic [ZR_IDX_W-1:0] cpr_slip_idx;
  input logic [ZR_FE_SAT_W-1:0] fe_sat;
  input logic [ZR_LLR_SCALE_W-1:0] mon_llr_scale;
  input logic mon_los;
  input logic mon_sing_req;
  input logic [ZR_MON_SNR_W-1:0] mon_snr_x;
  input logic [ZR_MON_SNR_W-1:0] mon_snr_y;
  input logic [ZR_MON_POW_W-1:0] mon_err_pow_x;
  input logic [ZR_MON_POW_W-1:0] mon_err_pow_y;
  input logic [ZR_MON_POW_W-1:0] mon_sig_pow_x;
  input logic [ZR_MON_POW_W-1:0] mon_sig_pow_y;
  input logic [ACT_W-1:0] mon_tr_act;
  input logic [ACT_W-1:0] mon_blk_slips;
  input logic [ZR_MON_SNR_W-1:0] mon_snr_seq;
  input logic mon_eq_lock;
  input logic mon_car_lock;
  input logic mon_tim_lock;
  input logic mon_sing_hold;
  input logic mon_snr_stb;

  wire pready;
  wire [DATA_W-1:0] prdata;
  wire pslverr;
  wire irq;
  wire [ZR_SB_W-1:0] csr_sb;
  wire csr_fmt;
  wire csr_dc_en;
  wire [ZR_DC_SHIFT_W-1:0] csr_dc_shift;
  wire csr_gs_en;
  wire csr_gs_frz;
  wire [ZR_GS_BLK_W-1:0] csr_gs_blk;
  wire [ZR_GS_STEP_W-1:0] csr_gs_step;
  wire [ZR_GS_PWR_W-1:0] csr_gs_pwr;
  wire [ZR_GAIN_W-1:0] csr_gain_xi;
  wire [ZR_GAIN_W-1:0] csr_gain_xq;
  wire [ZR_GAIN_W-1:0] csr_gain_yi;
  wire [ZR_GAIN_W-1:0] csr_gain_yq;
  wire [ZR_SKEW_W-1:0] csr_skew_x;
  wire [ZR_SKEW_W-1:0] csr_skew_y;
  wire csr_tr_en;
  wire [ZR_TR_KP_W-1:0] csr_tr_kp;
  wire [ZR_TR_KI_W-1:0] csr_tr_ki;
  wire [ZR_TR_DLY_W-1:0] csr_tr_dly;
  wire [ZR_TR_IVL_W-1:0] csr_tr_ivl;
  wire [ZR_TR_GEAR_W-1:0] csr_tr_gkp;
  wire [ZR_TR_GEAR_W-1:0] csr_tr_gki;
  wire [ZR_CMA_BEATS_W-1:0] csr_cma_beats;
  wire [ZR_R2_W-1:0] csr_cma_r2;
  wire [ZR_R2_W-1:0] csr_qpsk_r2;
  wire [ZR_R2_W-1:0] csr_qam_r2a;
  wire [ZR_R2_W-1:0] csr_qam_r2b;
  wire [ZR_R2_W-1:0] csr_qam_r2c;
  wire [ZR_R2_W-1:0] csr_qam_thr_lo;
  wire [ZR_R2_W-1:0] csr_qam_thr_hi;
  wire [ZR_MSEL_W-1:0] csr_upd_msel;
  wire [ZR_STEP_W-1:0] csr_upd_step;
  wire [ZR_NFILT-1:0] csr_upd_freeze;
  wire [ZR_LEAK_W-1:0] csr_upd_leak;
  wire [ZR_TAP_W-1:0] csr_upd_spike;
  wire [ZR_AMP_SHIFT_W-1:0] csr_amp_shift;
  wire [ZR_AMP_TGT_W-1:0] csr_amp_qam;
  wire [ZR_AMP_TGT_W-1:0] csr_amp_qpsk;
  wire [ZR_RUNG_BEATS_W-1:0] csr_rung_beats;
  wire [ZR_STEP_W-1:0] csr_upd_start;
  wire csr_foe_en;
  wire [ZR_FOE_AVG_W-1:0] csr_foe_avg;
  wire [ZR_FOE_ALPHA_W-1:0] csr_foe_alpha;
  wire csr_cpr_en;
  wire [ZR_SLIP_THR_W-1:0] csr_slip_thr;
  wire [ZR_LLR_SCALE_W-1:0] csr_llr_scale;
  wire csr_llr_auto;
  wire [ZR_MON_BLK_W-1:0] csr_mon_blk;
  wire csr_mon_los_en;
  wire csr_mon_sing_en;
  wire [ZR_MON_CNT_W-1:0] csr_mon_lock_n;
  wire [ZR_MON_CNT_W-1:0] csr_mon_unlock_n;
  wire [ZR_MON_THR_W-1:0] csr_mon_los_lo;
  wire [ZR_MON_THR_W-1:0] csr_mon_los_hi;
  wire [ZR_MON_BEATS_W-1:0] csr_mon_los_on;
  wire [ZR_MON_BEATS_W-1:0] csr_mon_los_off;
  wire [ZR_MON_RATIO_W-1:0] csr_mon_eq_thr;
  wire [ZR_MON_RATIO_W-1:0] csr_mon_slip_max;
  wire [ZR_MON_THR_W-1:0] csr_mon_tr_thr;
  wire [ZR_MON_RATIO_W-1:0] csr_mon_sing_thr;
  wire [ZR_MON_BEATS_W-1:0] csr_mon_sing_hold;
  wire [ZR_MON_RATIO_W-1:0] csr_mon_llr_gain;
  wire csr_snap;
  wire [6:0] csr_tap_addr;
  wire csr_tap_we;
  wire [DATA_W-1:0] csr_tap_wdata;
  wire [ZR_SB_W-1:0] dmap_sb;

  zr_csr u_csr (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .pready           (pready),
      .prdata           (prdata),
      .pslverr          (pslverr),
      .irq              (irq),
      .csr_sb           (csr_sb),
      .csr_fmt          (csr_fmt),
      .csr_dc_en        (csr_dc_en),
      .csr_dc_shift     (csr_dc_shift),
      .csr_gs_en        (csr_gs_en),
      .csr_gs_frz       (csr_gs_frz),
      .csr_gs_blk       (csr_gs_blk),
      .csr_gs_step      (csr_gs_step),
      .csr_gs_pwr       (csr_gs_pwr),
      .csr_gain_xi      (csr_gain_xi),
      .csr_gain_xq      (csr_gain_xq),
      .csr_gain_yi      (csr_gain_yi),
      .csr_gain_yq      (csr_gain_yq),
      .csr_skew_x       (csr_skew_x),
      .csr_skew_y       (csr_skew_y),
      .csr_tr_en        (csr_tr_en),
      .csr_tr_kp        (csr_tr_kp),
      .csr_tr_ki        (csr_tr_ki),
      .csr_tr_gkp       (csr_tr_gkp),
      .csr_tr_gki       (csr_tr_gki),
      .csr_tr_dly       (csr_tr_dly),
      .csr_tr_ivl       (csr_tr_ivl),
      .csr_cma_beats    (csr_cma_beats),
      .csr_cma_r2       (csr_cma_r2),
      .csr_qpsk_r2      (csr_qpsk_r2),
      .csr_qam_r2a      (csr_qam_r2a),
      .csr_qam_r2b      (csr_qam_r2b),
      .csr_qam_r2c      (csr_qam_r2c),
      .csr_qam_thr_lo   (csr_qam_thr_lo),
      .csr_qam_thr_hi   (csr_qam_thr_hi),
      .csr_upd_msel     (csr_upd_msel),
      .csr_upd_step     (csr_upd_step),
      .csr_upd_freeze   (csr_upd_freeze),
      .csr_upd_leak     (csr_upd_leak),
      .csr_upd_spike    (csr_upd_spike),
      .csr_amp_shift    (csr_amp_shift),
      .csr_amp_qam      (csr_amp_qam),
      .csr_amp_qpsk     (csr_amp_qpsk),
      .csr_rung_beats   (csr_rung_beats),
      .csr_upd_start    (csr_upd_start),
      .csr_foe_en       (csr_foe_en),
      .csr_foe_avg      (csr_foe_avg),
      .csr_foe_alpha    (csr_foe_alpha),
      .csr_cpr_en       (csr_cpr_en),
      .csr_slip_thr     (csr_slip_thr),
      .csr_llr_scale    (csr_llr_scale),
      .csr_snap         (csr_snap),
      .csr_tap_addr     (csr_tap_addr),
      .csr_tap_we       (csr_tap_we),
      .csr_tap_wdata    (csr_tap_wdata),
      .upd_tap_rdata    (upd_tap_rdata),
      .upd_snap_seq     (upd_snap_seq),
      .upd_epoch        (upd_epoch),
      .upd_sat_cnt      (upd_sat_cnt),
      .fe_pow           (fe_pow),
      .fe_sat           (fe_sat),
      .fe_sb            (fe_sb),
      .tr_sat           (tr_sat),
      .tr_fine          (tr_fine),
      .err_rde          (err_rde),
      .foe_freq         (foe_freq),
      .cpr_slip_cnt     (cpr_slip_cnt),
      .cpr_slip_idx     (cpr_slip_idx),
      .dmap_sb          (dmap_sb),
      .csr_llr_auto     (csr_llr_auto),
      .csr_mon_blk      (csr_mon_blk),
      .csr_mon_los_en   (csr_mon_los_en),
      .csr_mon_sing_en  (csr_mon_sing_en),
      .csr_mon_lock_n   (csr_mon_lock_n),
      .csr_mon_unlock_n (csr_mon_unlock_n),
      .csr_mon_los_lo   (csr_mon_los_lo),
      .csr_mon_los_hi   (csr_mon_los_hi),
      .csr_mon_los_on   (csr_mon_los_on),
      .csr_mon_los_off  (csr_mon_los_off),
      .csr_mon_eq_thr   (csr_mon_eq_thr),
      .csr_mon_slip_max (csr_mon_slip_max),
      .csr_mon_tr_thr   (csr_mon_tr_thr),
      .csr_mon_sing_thr (csr_mon_sing_thr),
      .csr_mon_sing_hold(csr_mon_sing_hold),
      .csr_mon_llr_gain (csr_mon_llr_gain),
      .mon_llr_scale    (mon_llr_scale),
      .mon_los          (mon_los),
      .mon_sing_req     (mon_sing_req),
      .mon_snr_x        (mon_snr_x),
      .mon_snr_y        (mon_snr_y),
      .mon_err_pow_x    (mon_err_pow_x),
      .mon_err_pow_y    (mon_err_pow_y),
      .mon_sig_pow_x    (mon_sig_pow_x),
      .mon_sig_pow_y    (mon_sig_pow_y),
      .mon_tr_act       (mon_tr_act),
      .mon_blk_slips    (mon_blk_slips),
      .mon_snr_seq      (mon_snr_seq),
      .mon_eq_lock      (mon_eq_lock),
      .mon_car_lock     (mon_car_lock),
      .mon_tim_lock     (mon_tim_lock),
      .mon_sing_hold    (mon_sing_hold),
      .mon_snr_stb      (mon_snr_stb)
  );

  wire [SETTINGS_W-1:0] settings = {
    csr_fmt,
    csr_dc_en,
    csr_dc_shift,
    csr_gs_en,
    csr_gs_frz,
    csr_gs_blk,
    csr_gs_step,
    csr_gs_pwr,
    csr_gain_xi,
    csr_gain_xq,
    csr_gain_yi,
    csr_gain_yq,
    csr_skew_x,
    csr_skew_y,
    csr_tr_en,
    csr_tr_kp,
    csr_tr_ki,
    csr_tr_gkp,
    csr_tr_gki,
    csr_tr_dly,
    csr_tr_ivl,
    csr_cma_beats,
    csr_cma_r2,
    csr_qpsk_r2,
    csr_qam_r2a,
    csr_qam_r2b,
    csr_qam_r2c,
    csr_qam_thr_lo,
    csr_qam_thr_hi,
    csr_upd_msel,
    csr_upd_step,
    csr_upd_freeze,
    csr_upd_leak,
    csr_upd_spike,
    csr_amp_shift,
    csr_amp_qam,
    csr_amp_qpsk,
    csr_rung_beats,
    csr_upd_start,
    csr_foe_en,
    csr_foe_avg,
    csr_foe_alpha,
    csr_cpr_en,
    csr_slip_thr,
    csr_llr_scale,
    csr_llr_auto,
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
    csr_mon_llr_gain
  };

  // Start in reset
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) begin
      m_reset : assume (!rst_n);
    end
  end

  // Keep the APB4 master legal
  logic past_setup;
  logic past_wait;
  logic [11:0] past_paddr;
  logic past_pwrite;
  logic [DATA_W-1:0] past_pwdata;
  logic [3:0] past_pstrb;

  always_ff @(posedge clk) begin
    past_setup  <= psel && !penable;
    past_wait   <= psel && penable && !pready;
    past_paddr  <= paddr;
    past_pwrite <= pwrite;
    past_pwdata <= pwdata;
    past_pstrb  <= pstrb;
  end

  wire apb_hold = past_setup || past_wait;

  always_comb begin
    if (first) begin
      m_apb_idle : assume (!psel);
    end
    if (!psel) begin
      m_apb_enable : assume (!penable);
    end
    if (!first && apb_hold) begin
      m_apb_access : assume (psel && penable);
      m_apb_stable :
      assume ((paddr == past_paddr) && (pwrite == past_pwrite)
          && (pwdata == past_pwdata) && (pstrb == past_pstrb));
    end
    if (!first && !apb_hold) begin
      m_apb_setup : assume (!penable);
    end
  end

  // Return the sideband from a short fixed delay
  logic [ZR_SB_W-1:0] dmap_line[DMAP_DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < DMAP_DELAY; stage++) dmap_line[stage] <= '0;
    end else begin
      dmap_line[0] <= csr_sb;
      for (int stage = 1; stage < DMAP_DELAY; stage++) dmap_line[stage] <= dmap_line[stage-1];
    end
  end

  assign dmap_sb = dmap_line[DMAP_DELAY-1];

  // Decode the transfer in its access phase
  wire [WORD_W-1:0] word = paddr[11:2];
  wire access = psel && penable && pready;
  wire write_access = access && pwrite;
  wire read_access = access && !pwrite;
  wire setting_word = (word == 10'h040) || ((word >= 10'h044) && (word <= 10'h049))
      || ((word >= 10'h04C) && (word <= 10'h056)) || ((word >= 10'h058) && (word <= 10'h05A))
      || (word == 10'h05C) || (word == 10'h060) || (word == 10'h064)
      || ((word >= 10'h068) && (word <= 10'h06D));
  wire tap_word = (word >= TAP_FIRST) && (word <= TAP_LAST);
  wire idx_word = (word == REG_CMT_IDX_LO) || (word == REG_CMT_IDX_HI);
  wire shadow_write = write_access && (setting_word || idx_word || tap_word);
  wire ctrl_write = write_access && (word == REG_CMT_CTRL) && pstrb[0];
  wire arm_try = ctrl_write && pwdata[CTRL_ARM] && !pwdata[CTRL_CANCEL];
  wire cancel_try = ctrl_write && pwdata[CTRL_CANCEL] && !pwdata[CTRL_ARM];
  wire arm_done = arm_try && !pslverr;
  wire cancel_done = cancel_try && !pslverr;
  wire [DATA_W-1:0] byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  // Count the input beats
  wire beat = csr_sb[ZR_SB_VLD];
  wire cmt_mark = beat && csr_sb[ZR_SB_CMT];
  wire scmt_mark = beat && csr_sb[ZR_SB_SCMT];
  wire [ZR_OFF_W-1:0] mark_off = csr_sb[ZR_SB_OFF_LSB+:ZR_OFF_W];
  wire [ZR_SOFF_W-1:0] mark_soff = csr_sb[ZR_SB_SOFF_LSB+:ZR_SOFF_W];
  logic [IDX_W-1:0] beat_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_idx <= '0;
    end else if (beat) begin
      beat_idx <= beat_idx + IDX_W'(ZR_LANES);
    end
  end

  wire [IDX_W:0] idx_now = {1'b0, beat_idx};
  wire [IDX_W:0] idx_arm = idx_now + LANES;

  // Keep a copy of S
  logic [IDX_W-1:0] commit_idx;
  wire [DATA_W-1:0] idx_lo = commit_idx[DATA_W-1:0];
  wire [DATA_W-1:0] idx_hi = commit_idx[IDX_W-1:DATA_W];
  wire [IDX_W:0] idx_s = {1'b0, commit_idx};
  wire [IDX_W:0] idx_p = {idx_s[IDX_W-1:0], 1'b0} - SAMPLE_BACK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_idx <= '0;
    end else if (arm_done && pwdata[CTRL_NEXT]) begin
      commit_idx <= IDX_W'(idx_arm + LEAD);
    end else if (write_access && !pslverr && (word == REG_CMT_IDX_LO)) begin
      commit_idx[DATA_W-1:0] <= (idx_lo & ~byte_mask) | (pwdata & byte_mask);
    end else if (write_access && !pslverr && (word == REG_CMT_IDX_HI)) begin
      commit_idx[IDX_W-1:DATA_W] <= (idx_hi & ~byte_mask) | (pwdata & byte_mask);
    end
  end

  // Follow the commit from the arm to its end. It ends when the marker has
  // come back on dmap_sb and ZR_LAT_TOTAL beats have passed since the cmt
  // beat, whichever is later.
  logic busy;
  logic cmt_seen_q;
  logic scmt_seen_q;
  logic tail;
  logic drained_q;
  logic have_cmt;
  logic [IDX_W-1:0] last_cmt_idx;
  logic have_scmt;
  logic [IDX_W-1:0] last_scmt_s;
  logic [FLIGHT_W-1:0] flight_left;
  logic [SETTINGS_W-1:0] past_settings;

  wire cmt_seen = cmt_seen_q || cmt_mark;
  wire scmt_seen = scmt_seen_q || scmt_mark;
  wire drain_now = dmap_sb[ZR_SB_VLD] && dmap_sb[ZR_SB_CMT];
  wire flown = idx_now >= {1'b0, last_cmt_idx} + FLIGHT;
  wire done = busy && cmt_seen_q && flown && (drain_now || drained_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy        <= 1'b0;
      cmt_seen_q  <= 1'b0;
      scmt_seen_q <= 1'b0;
      tail        <= 1'b0;
    end else begin
      tail <= done;
      if (arm_done) begin
        busy        <= 1'b1;
        cmt_seen_q  <= 1'b0;
        scmt_seen_q <= 1'b0;
      end else if (busy) begin
        busy        <= !(done || cancel_done);
        cmt_seen_q  <= cmt_seen;
        scmt_seen_q <= scmt_seen;
      end
    end
  end

  // Remember the marker return, the last cmt beat and the last scmt commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_q <= 1'b0;
      have_cmt <= 1'b0;
      last_cmt_idx <= '0;
      have_scmt <= 1'b0;
      last_scmt_s <= '0;
      flight_left <= '0;
    end else begin
      drained_q <= busy && cmt_seen && !done && (drain_now || drained_q);
      if (cmt_mark) begin
        have_cmt <= 1'b1;
        last_cmt_idx <= beat_idx;
      end
      if (scmt_mark) begin
        have_scmt <= 1'b1;
        last_scmt_s <= commit_idx;
      end
      if (cmt_mark) begin
        flight_left <= FLIGHT_W'(ZR_LAT_TOTAL - 1);
      end else if (flight_left != '0) begin
        flight_left <= flight_left - 1'b1;
      end
    end
  end

  // Keep the previous cycle for the step properties
  logic past_ok;
  logic past_beat;
  logic past_cancel_try;
  logic past_cancel_err;
  logic past_busy;
  logic past_marked;
  logic past_tap_write;
  logic past_snap_cmd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_ok <= 1'b0;
    end else begin
      past_ok <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    past_beat <= beat;
    past_cancel_try <= cancel_try;
    past_cancel_err <= pslverr;
    past_busy <= busy;
    past_marked <= cmt_seen || scmt_seen;
    past_tap_write <= write_access && tap_word && !pslverr;
    past_snap_cmd <= write_access && (word == REG_CMD) && pstrb[0] && pwdata[CMD_SNAP] && !pslverr;
  end

  // Stay inside the first 2^62 symbols so that the index never wraps
  always_comb begin
    m_index_range : assume (beat_idx[IDX_W-1:INDEX_LIMIT_W] == '0);
  end

  // Settings hold from the arm to the cycle after the marker returns. Each
  // cycle is compared with the one before, because a copy of the settings
  // at the arm makes the proof more than twice as slow.
  always_comb begin
    if (rst_n && past_ok && (busy || tail)) begin
      a_settings_hold : assert (settings == past_settings);
    end
  end

  // Shadow writes are refused while the commit is open
  always_comb begin
    if (rst_n && busy && shadow_write) begin
      a_locked_refused : assert (pslverr);
    end
  end

  always_comb begin
    if (rst_n && past_ok) begin
      a_tap_write : assert (csr_tap_we == past_tap_write);
    end
  end

  always_comb begin
    if (rst_n && read_access && idx_word) begin
      a_idx_read : assert (prdata == ((word == REG_CMT_IDX_LO) ? idx_lo : idx_hi));
    end
  end

  // The bank unlocks when no commit is open
  always_comb begin
    if (rst_n && !busy && write_access && idx_word) begin
      a_unlocked : assert (!pslverr);
    end
  end

  // Tap reads pass the snapshot word of the addressed coefficient
  always_comb begin
    if (rst_n && read_access && tap_word) begin
      a_tap_read : assert ((prdata == upd_tap_rdata) && (csr_tap_addr == word[6:0]) && !pslverr);
    end
    if (rst_n && past_ok) begin
      a_snap_pulse : assert (csr_snap == past_snap_cmd);
    end
  end

  // Arms follow the lead rule
  always_comb begin
    if (rst_n && arm_try) begin
      a_arm_rule : assert (pslverr == (busy || (!pwdata[CTRL_NEXT] && (idx_s < idx_arm + LEAD))));
    end
  end

  // Markers only inside an open commit, one of each
  always_comb begin
    if (rst_n && (cmt_mark || scmt_mark)) begin
      a_mark_open : assert (busy);
    end
    if (rst_n && busy) begin
      a_cmt_once : assert (!(cmt_seen_q && cmt_mark));
      a_scmt_once : assert (!(scmt_seen_q && scmt_mark));
    end
  end

  // The cmt marker falls on the beat that holds S
  always_comb begin
    if (rst_n && busy && beat && !cmt_seen_q) begin
      a_cmt_place : assert (cmt_mark == ((idx_now <= idx_s) && (idx_s < idx_now + LANES)));
    end
    if (rst_n && cmt_mark) begin
      a_cmt_off : assert ((IDX_W + 1)'(mark_off) == idx_s - idx_now);
    end
  end

  // The scmt marker falls on the beat that holds sample 2S - 12
  always_comb begin
    if (rst_n && busy && beat && !scmt_seen_q) begin
      a_scmt_place :
      assert (scmt_mark == (({idx_now[IDX_W-1:0], 1'b0} <= idx_p)
          && (idx_p < {idx_now[IDX_W-1:0], 1'b0} + 2 * LANES)));
    end
    if (rst_n && scmt_mark) begin
      a_scmt_off : assert ((IDX_W + 1)'(mark_soff) == idx_p - {idx_now[IDX_W-1:0], 1'b0});
    end
  end

  // The next scmt comes after the dual path of the last commit is free,
  // ZR_LAT_TR + 3 beats after its cmt beat, and the commit flight puts it at
  // least ZR_LAT_TOTAL + 3 beats after it. S of the new commit is at least
  // (ZR_LAT_TOTAL + 5) L above that beat and (ZR_LAT_TOTAL + 4) L + 1 above
  // the last S, so P = 2S - 14 is at least 2 (ZR_LAT_TOTAL + 4) L + 2 above
  // the last P.
  always_comb begin
    if (rst_n && scmt_mark && have_cmt) begin
      a_space_need : assert (idx_now >= {1'b0, last_cmt_idx} + DUAL_FREE);
      a_space_beat : assert (idx_now >= {1'b0, last_cmt_idx} + FLIGHT + LEAD);
      a_space_s : assert (idx_s >= {1'b0, last_cmt_idx} + FLIGHT + LANES + LEAD + LANES);
      a_space_p : assert (idx_s >= {1'b0, last_scmt_s} + FLIGHT + LEAD + LANES + 1);
    end
  end

  // The bank stays locked for the whole flight
  always_comb begin
    if (rst_n && have_cmt && !flown && !cmt_mark) begin
      a_flight_lock : assert (busy);
    end
  end

  // Completion needs exactly one cmt marker
  always_comb begin
    if (rst_n && done) begin
      a_done_once : assert (cmt_seen_q);
    end
  end

  // Cancels are taken only before the first marker
  always_comb begin
    if (rst_n && cancel_try && (!busy || cmt_seen || scmt_seen)) begin
      a_cancel_refused : assert (pslverr);
    end
    if (rst_n && past_ok && past_cancel_try && !past_cancel_err) begin
      a_cancel_clean : assert (!cmt_mark && !scmt_mark);
    end
    if (rst_n && past_ok && past_cancel_try && past_busy && !past_marked && !cmt_mark && !scmt_mark) begin
      a_cancel_taken : assert (!past_cancel_err);
    end
  end

  // Follow every reacquisition request to its input beat
  wire  sb_cmt = csr_sb[ZR_SB_CMT];
  wire  sb_reacq = csr_sb[ZR_SB_REACQ];
  wire  reacq_cmd = write_access && !pslverr && (word == REG_CMD) && pstrb[0] && pwdata[CMD_REACQ];
  wire  reacq_ask = reacq_cmd || mon_los;
  logic reacq_ask_d1;
  logic reacq_ask_d2;
  logic reacq_carry;
  logic los_run;

  // A request is due on the second beat after it, and a cmt beat passes it on
  wire  reacq_due = reacq_ask_d2 || reacq_carry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reacq_ask_d1 <= 1'b0;
      reacq_ask_d2 <= 1'b0;
      reacq_carry  <= 1'b0;
      los_run      <= 1'b0;
    end else begin
      reacq_ask_d1 <= reacq_ask;
      reacq_ask_d2 <= reacq_ask_d1;
      reacq_carry  <= reacq_due && sb_cmt;
      los_run      <= mon_los && (arm_done || los_run);
    end
  end

  // Reacquisitions land where the interface chapter puts them
  always_comb begin
    if (rst_n) begin
      a_reacq_place : assert (sb_reacq == (reacq_due && !sb_cmt));
      a_reacq_cmt : assert (!(sb_reacq && sb_cmt));
    end
  end

  // Reach commits and cancels under a loss of signal
  always_comb begin
    if (rst_n) begin
      c_reacq_moved : cover (reacq_due && cmt_mark);
      c_los_done : cover (done && los_run && mon_los);
      c_los_cancel : cover (cancel_done && los_run && mon_los);
      c_los_split : cover (busy && los_run && scmt_mark && !cmt_mark && sb_reacq);
    end
  end

  // Beats never stop once started
  always_comb begin
    if (rst_n && past_ok && past_beat) begin
      a_beat_steady : assert (beat);
    end
  end

  // Decode the refusal table of the register chapter
  localparam [WORD_W-1:0] REG_UPD_CTRL = 10'h058;

  wire ro_word = (word == 10'h000) || (word == 10'h001) || ((word >= 10'h008) && (word <= 10'h00A))
      || ((word >= 10'h080) && (word <= 10'h082)) || ((word >= 10'h084) && (word <= 10'h094))
      || ((word >= 10'h098) && (word <= 10'h09F));
  wire cmd_word = (word >= 10'h004) && (word <= 10'h005);
  wire int_word = (word == 10'h00C) || (word == 10'h00D);
  wire tap_page = (word >= TAP_FIRST) && (word <= 10'h27F);
  wire mapped_word = ro_word || cmd_word || int_word || idx_word || setting_word || tap_word;
  wire [ZR_MSEL_W-1:0] msel_new = pstrb[0] ? pwdata[ZR_MSEL_W-1:0] : csr_upd_msel;
  wire msel_over = (word == REG_UPD_CTRL) && ((1 << msel_new) > ZR_UPD_LANES);
  wire ctrl_any = (word == REG_CMT_CTRL) && pstrb[0];
  wire ctrl_both = ctrl_any && pwdata[CTRL_ARM] && pwdata[CTRL_CANCEL];
  wire arm_bad = ctrl_any && pwdata[CTRL_ARM] && !pwdata[CTRL_CANCEL]
      && (busy || (!pwdata[CTRL_NEXT] && (idx_s < idx_arm + LEAD)));
  wire cancel_bad = ctrl_any && pwdata[CTRL_CANCEL] && !pwdata[CTRL_ARM]
      && (!busy || cmt_seen || scmt_seen);
  wire refuse_expect = !mapped_word
      || (pwrite && ro_word)
      || (pwrite && (setting_word || idx_word) && busy)
      || (pwrite && tap_word && (busy || (pstrb != 4'hF)))
      || (pwrite && msel_over)
      || (pwrite && (ctrl_both || arm_bad || cancel_bad));
  logic past_refused_write;

  // A cancel in time is refused only if a marker is set at its access edge,
  // which a_cancel_taken and a_cancel_clean check a cycle later
  wire cancel_open = pwrite && ctrl_any && pwdata[CTRL_CANCEL] && !pwdata[CTRL_ARM] && !cancel_bad;

  always_ff @(posedge clk) begin
    past_settings <= settings;
    past_refused_write <= write_access && pslverr;
  end

  // Refuse exactly the transfers of the table, and nothing else
  always_comb begin
    if (rst_n && access && !cancel_open) begin
      a_refuse_table : assert (pslverr == refuse_expect);
    end
    if (rst_n && !access) begin
      a_refuse_idle : assert (!pslverr);
    end
    if (rst_n && read_access && pslverr) begin
      a_refuse_read_zero : assert (prdata == '0);
    end
    if (rst_n && past_ok && past_refused_write) begin
      a_refuse_keeps : assert (settings == past_settings);
    end
  end

  // Reach every cause of a refusal
  always_comb begin
    if (rst_n && access) begin
      c_unmapped : cover (!mapped_word && pslverr);
      c_ro_write : cover (pwrite && ro_word && pslverr);
      c_tap_strobe : cover (pwrite && tap_word && !busy && (pstrb != 4'hF) && pslverr);
      c_tap_beyond : cover (tap_page && !tap_word && pslverr);
      c_msel : cover (pwrite && msel_over && !busy && pslverr);
      c_both : cover (pwrite && ctrl_both && pslverr);
      c_cancel_idle : cover (pwrite && cancel_bad && !busy && pslverr);
    end
  end

  // Reach the interesting cases
  always_comb begin
    if (rst_n) begin
      c_done : cover (done);
      c_split : cover (busy && scmt_mark && !cmt_mark);
      c_cancel : cover (cancel_done);
      c_cancel_late : cover (cancel_try && busy && scmt_seen && !cmt_seen);
      c_locked_write : cover (busy && cmt_seen && shadow_write);
      c_rearm : cover (arm_done && tail);
      c_early_drain : cover (busy && drained_q && !flown && shadow_write && pslverr);
      c_rearm_first : cover (arm_done && have_cmt && (idx_arm == {1'b0, last_cmt_idx} + FLIGHT + 2 * LANES));
    end
  end

  // Tie the sequencer to the copies above so that induction closes
  localparam [1:0] SEQ_IDLE = 2'd0;
  localparam [1:0] SEQ_ARMED = 2'd1;
  localparam [1:0] SEQ_SPLIT = 2'd2;
  localparam [1:0] SEQ_DRAIN = 2'd3;

  wire [1:0] seq_state = !busy ? SEQ_IDLE : cmt_seen ? SEQ_DRAIN : scmt_seen ? SEQ_SPLIT : SEQ_ARMED;
  wire counting = busy && !cmt_seen;
  int line_marks;

  always_comb begin
    line_marks = int'(cmt_mark);
    for (int stage = 0; stage < DMAP_DELAY; stage++) begin
      line_marks += int'(dmap_line[stage][ZR_SB_VLD] && dmap_line[stage][ZR_SB_CMT]);
    end
  end

  always_comb begin
    if (rst_n) begin
      l_state : assert (u_csr.u_seq.state_q == seq_state);
      l_commit_idx : assert (commit_idx == {u_csr.cmt_idx_hi_q, u_csr.cmt_idx_lo_q});
      l_in_idx : assert (u_csr.u_seq.in_idx == (beat ? beat_idx + IDX_W'(ZR_LANES) : '0));
      l_lead_idx : assert (u_csr.u_seq.lead_idx == u_csr.u_seq.in_idx + IDX_W'(LEAD));
      l_first_beat : assert (beat || (beat_idx == '0));
      l_line : assert (line_marks == ((busy && cmt_seen && !drained_q) ? 1 : 0));
      l_drained : assert (u_csr.u_seq.drain_seen_q == drained_q);
      l_flight : assert (u_csr.u_seq.flight_q == (cmt_mark ? FLIGHT_W'(ZR_LAT_TOTAL) : flight_left));
      l_flight_idx :
      assert (cmt_mark || (!have_cmt && (flight_left == '0)) || (have_cmt && flown && (flight_left == '0))
          || (have_cmt && !flown
          && (idx_now + (IDX_W + 1)'(flight_left) * LANES == {1'b0, last_cmt_idx} + FLIGHT)));
      l_align : assert ((beat_idx % ZR_LANES == 0) && (last_cmt_idx % ZR_LANES == 0));
      l_order : assert ((have_cmt == have_scmt) || (busy && scmt_seen_q && !cmt_seen_q));
      l_behind : assert (!have_cmt || cmt_mark || ({1'b0, last_cmt_idx} + LANES <= idx_now));
    end
    if (rst_n && have_cmt && !busy) begin
      l_idle_far : assert (idx_now >= {1'b0, last_cmt_idx} + FLIGHT + LANES);
    end
    if (rst_n && have_cmt && busy && !cmt_seen_q) begin
      l_next_far : assert (idx_now >= {1'b0, last_cmt_idx} + FLIGHT + LANES);
    end
    if (rst_n && have_cmt && busy && !cmt_seen_q && !scmt_seen_q) begin
      l_next_s : assert (idx_s >= {1'b0, last_cmt_idx} + FLIGHT + LANES + LEAD + LANES);
    end
    if (rst_n && have_cmt && !(busy && scmt_seen_q && !cmt_seen_q)) begin
      l_pair : assert (({1'b0, last_cmt_idx} <= {1'b0, last_scmt_s})
          && ({1'b0, last_scmt_s} < {1'b0, last_cmt_idx} + LANES));
    end
    if (rst_n && busy && scmt_seen_q && !cmt_seen_q) begin
      l_split : assert (have_scmt && (last_scmt_s == commit_idx));
    end
    if (rst_n && busy && cmt_seen_q) begin
      l_drain : assert (scmt_seen_q && have_cmt && (last_scmt_s == commit_idx)
          && ({1'b0, last_cmt_idx} <= idx_s) && (idx_s < {1'b0, last_cmt_idx} + LANES));
    end
    if (rst_n && counting) begin
      l_ahead : assert (idx_s >= idx_now + LANES);
      l_distance : assert (u_csr.u_seq.distance == IDX_W'(idx_s - idx_now + LANES));
    end
  end

endmodule
