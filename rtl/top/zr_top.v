// Zaratite-DSP top level

module zr_top (
    clk,
    rst_n,
    adc_xi,
    adc_xq,
    adc_yi,
    adc_yq,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    pready,
    prdata,
    pslverr,
    fec_vld,
    fec_idx,
    fec_x_hard,
    fec_x_llr,
    fec_y_hard,
    fec_y_llr,
    syn_phase,
    syn_stb,
    irq
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  input wire clk;
  input wire rst_n;

  // ADC lanes, sample s of the beat at bits [8s +: 8], s = 0 first in time
  input wire [ZR_SMPS*ZR_ADC_W-1:0] adc_xi;
  input wire [ZR_SMPS*ZR_ADC_W-1:0] adc_xq;
  input wire [ZR_SMPS*ZR_ADC_W-1:0] adc_yi;
  input wire [ZR_SMPS*ZR_ADC_W-1:0] adc_yq;

  // APB4 host port
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [11:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire pready;
  output wire [31:0] prdata;
  output wire pslverr;

  // FEC port
  output wire fec_vld;
  output wire [ZR_IDX_W-1:0] fec_idx;
  output wire [ZR_LANES*ZR_HARD_W-1:0] fec_x_hard;
  output wire [ZR_LANES*4*ZR_LLR_W-1:0] fec_x_llr;
  output wire [ZR_LANES*ZR_HARD_W-1:0] fec_y_hard;
  output wire [ZR_LANES*4*ZR_LLR_W-1:0] fec_y_llr;

  // clock synthesizer
  output wire [ZR_SYN_W-1:0] syn_phase;
  output wire syn_stb;

  output wire irq;

  localparam integer SMP_BUS_W = ZR_SMPS * ZR_SMP_W;
  localparam integer WIN_BUS_W = ZR_WIN_SMPS * ZR_SMP_W;
  localparam integer LANE_BUS_W = ZR_LANES * ZR_NTAPS * ZR_SMP_W;
  localparam integer SYM_BUS_W = ZR_LANES * ZR_SMP_W;
  localparam integer ERR_BUS_W = ZR_UPD_LANES * ZR_ERR_W;

  wire                               rst_sync_n;

  // settings from the shadow bank
  wire                               csr_fmt;
  wire                               csr_dc_en;
  wire [          ZR_DC_SHIFT_W-1:0] csr_dc_shift;
  wire                               csr_gs_en;
  wire                               csr_gs_frz;
  wire [            ZR_GS_BLK_W-1:0] csr_gs_blk;
  wire [           ZR_GS_STEP_W-1:0] csr_gs_step;
  wire [            ZR_GS_PWR_W-1:0] csr_gs_pwr;
  wire [              ZR_GAIN_W-1:0] csr_gain_xi;
  wire [              ZR_GAIN_W-1:0] csr_gain_xq;
  wire [              ZR_GAIN_W-1:0] csr_gain_yi;
  wire [              ZR_GAIN_W-1:0] csr_gain_yq;
  wire [              ZR_SKEW_W-1:0] csr_skew_x;
  wire [              ZR_SKEW_W-1:0] csr_skew_y;
  wire                               csr_tr_en;
  wire [             ZR_TR_KP_W-1:0] csr_tr_kp;
  wire [             ZR_TR_KI_W-1:0] csr_tr_ki;
  wire [            ZR_TR_DLY_W-1:0] csr_tr_dly;
  wire [            ZR_TR_IVL_W-1:0] csr_tr_ivl;
  wire [           ZR_TR_GEAR_W-1:0] csr_tr_gkp;
  wire [           ZR_TR_GEAR_W-1:0] csr_tr_gki;
  wire [         ZR_CMA_BEATS_W-1:0] csr_cma_beats;
  wire [                ZR_R2_W-1:0] csr_cma_r2;
  wire [                ZR_R2_W-1:0] csr_qpsk_r2;
  wire [                ZR_R2_W-1:0] csr_qam_r2a;
  wire [                ZR_R2_W-1:0] csr_qam_r2b;
  wire [                ZR_R2_W-1:0] csr_qam_r2c;
  wire [                ZR_R2_W-1:0] csr_qam_thr_lo;
  wire [                ZR_R2_W-1:0] csr_qam_thr_hi;
  wire [              ZR_MSEL_W-1:0] csr_upd_msel;
  wire [              ZR_STEP_W-1:0] csr_upd_step;
  wire [               ZR_NFILT-1:0] csr_upd_freeze;
  wire [              ZR_LEAK_W-1:0] csr_upd_leak;
  wire [               ZR_TAP_W-1:0] csr_upd_spike;
  wire [         ZR_AMP_SHIFT_W-1:0] csr_amp_shift;
  wire [           ZR_AMP_TGT_W-1:0] csr_amp_qam;
  wire [           ZR_AMP_TGT_W-1:0] csr_amp_qpsk;
  wire [        ZR_RUNG_BEATS_W-1:0] csr_rung_beats;
  wire [              ZR_STEP_W-1:0] csr_upd_start;
  wire                               csr_foe_en;
  wire [           ZR_FOE_AVG_W-1:0] csr_foe_avg;
  wire [         ZR_FOE_ALPHA_W-1:0] csr_foe_alpha;
  wire                               csr_cpr_en;
  wire [          ZR_SLIP_THR_W-1:0] csr_slip_thr;
  wire [         ZR_LLR_SCALE_W-1:0] csr_llr_scale;

  // commands and host tap window
  wire                               csr_snap;
  wire [                        6:0] csr_tap_addr;
  wire                               csr_tap_we;
  wire [                       31:0] csr_tap_wdata;
  wire [                       31:0] upd_tap_rdata;
  wire [                       15:0] upd_snap_seq;
  wire [             ZR_EPOCH_W-1:0] upd_epoch;
  wire [                        7:0] upd_sat_cnt;

  // input beat sideband
  wire [                ZR_SB_W-1:0] csr_sb;

  // zr_fe
  wire [              SMP_BUS_W-1:0] fe_xi;
  wire [              SMP_BUS_W-1:0] fe_xq;
  wire [              SMP_BUS_W-1:0] fe_yi;
  wire [              SMP_BUS_W-1:0] fe_yq;
  wire [                ZR_SB_W-1:0] fe_sb;
  wire [               ZR_POW_W-1:0] fe_pow;
  wire [            ZR_FE_SAT_W-1:0] fe_sat;

  // zr_tr
  wire [              SMP_BUS_W-1:0] tr_xi;
  wire [              SMP_BUS_W-1:0] tr_xq;
  wire [              SMP_BUS_W-1:0] tr_yi;
  wire [              SMP_BUS_W-1:0] tr_yq;
  wire [                ZR_SB_W-1:0] tr_sb;
  wire                               tr_sat;
  wire [                       15:0] tr_fine;

  // dual path of sample-domain commits
  wire [ZR_DUAL_SLOTS*ZR_SMP_W-1:0] fe_dual_xi;
  wire [ZR_DUAL_SLOTS*ZR_SMP_W-1:0] fe_dual_xq;
  wire [ZR_DUAL_SLOTS*ZR_SMP_W-1:0] fe_dual_yi;
  wire [ZR_DUAL_SLOTS*ZR_SMP_W-1:0] fe_dual_yq;
  wire [ZR_DUAL_SLOTS*ZR_SMP_W-1:0] tr_dual_xi;
  wire [ZR_DUAL_SLOTS*ZR_SMP_W-1:0] tr_dual_xq;
  wire [ZR_DUAL_SLOTS*ZR_SMP_W-1:0] tr_dual_yi;
  wire [ZR_DUAL_SLOTS*ZR_SMP_W-1:0] tr_dual_yq;
  wire [             WIN_BUS_W-1:0] win_alt_xi;
  wire [             WIN_BUS_W-1:0] win_alt_xq;
  wire [             WIN_BUS_W-1:0] win_alt_yi;
  wire [             WIN_BUS_W-1:0] win_alt_yq;

  // zr_win
  wire [              WIN_BUS_W-1:0] win_xi;
  wire [              WIN_BUS_W-1:0] win_xq;
  wire [              WIN_BUS_W-1:0] win_yi;
  wire [              WIN_BUS_W-1:0] win_yq;
  wire [                ZR_SB_W-1:0] win_sb;
  wire [             LANE_BUS_W-1:0] win_lane_xi;
  wire [             LANE_BUS_W-1:0] win_lane_xq;
  wire [             LANE_BUS_W-1:0] win_lane_yi;
  wire [             LANE_BUS_W-1:0] win_lane_yq;

  // zr_mimo
  wire [              SYM_BUS_W-1:0] mimo_xi;
  wire [              SYM_BUS_W-1:0] mimo_xq;
  wire [              SYM_BUS_W-1:0] mimo_yi;
  wire [              SYM_BUS_W-1:0] mimo_yq;
  wire [                ZR_SB_W-1:0] mimo_sb;
  wire [    ZR_LANES*ZR_EPOCH_W-1:0] mimo_ep;

  // zr_err
  wire [              ERR_BUS_W-1:0] err_xi;
  wire [              ERR_BUS_W-1:0] err_xq;
  wire [              ERR_BUS_W-1:0] err_yi;
  wire [              ERR_BUS_W-1:0] err_yq;
  wire [                ZR_SB_W-1:0] err_sb;
  wire [ZR_UPD_LANES*ZR_EPOCH_W-1:0] err_ep;
  wire                               err_rde;
  wire [              ZR_RUNG_W-1:0] err_rung;

  // zr_upd
  wire [            ZR_TAPBUS_W-1:0] upd_taps;
  wire [             ZR_EPOCH_W-1:0] upd_taps_ep;
  wire                               upd_taps_pre;
  wire [               ZR_OFF_W-1:0] upd_taps_off;
  wire                               upd_reinit_done;
  // The monitor reads the reinit status once it is connected.
  // verilator lint_off UNUSEDSIGNAL
  wire                               upd_reinit_busy;
  wire [                        6:0] upd_reinit_sat;
  // verilator lint_on UNUSEDSIGNAL

  // zr_foe
  wire [              SYM_BUS_W-1:0] foe_xi;
  wire [              SYM_BUS_W-1:0] foe_xq;
  wire [              SYM_BUS_W-1:0] foe_yi;
  wire [              SYM_BUS_W-1:0] foe_yq;
  wire [                ZR_SB_W-1:0] foe_sb;
  wire [          ZR_FOE_FREQ_W-1:0] foe_freq;

  // zr_cpr
  wire [              SYM_BUS_W-1:0] cpr_xi;
  wire [              SYM_BUS_W-1:0] cpr_xq;
  wire [              SYM_BUS_W-1:0] cpr_yi;
  wire [              SYM_BUS_W-1:0] cpr_yq;
  wire [                ZR_SB_W-1:0] cpr_sb;
  wire [                        7:0] cpr_slip_cnt;
  wire [               ZR_IDX_W-1:0] cpr_slip_idx;

  // zr_dmap
  wire [                ZR_SB_W-1:0] dmap_sb;

  // zr_mon
  // verilog_format: off
  wire                   csr_llr_auto;
  wire [ZR_MON_BLK_W-1:0] csr_mon_blk;
  wire                   csr_mon_los_en;
  wire                   csr_mon_sing_en;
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
  wire [ZR_LLR_SCALE_W-1:0] mon_llr_scale;
  wire [ZR_LLR_SCALE_W-1:0] mon_llr_scale_cmt;
  wire                   mon_los;
  wire                   mon_sing_req;
  wire [ZR_MON_SNR_W-1:0] mon_snr_x;
  wire [ZR_MON_SNR_W-1:0] mon_snr_y;
  wire [ZR_MON_POW_W-1:0] mon_err_pow_x;
  wire [ZR_MON_POW_W-1:0] mon_err_pow_y;
  wire [ZR_MON_POW_W-1:0] mon_sig_pow_x;
  wire [ZR_MON_POW_W-1:0] mon_sig_pow_y;
  wire [16-1:0] mon_tr_act;
  wire [16-1:0] mon_blk_slips;
  wire [ZR_MON_SNR_W-1:0] mon_snr_seq;
  wire                   mon_eq_lock;
  wire                   mon_car_lock;
  wire                   mon_tim_lock;
  wire                   mon_sing_hold;
  wire                   mon_snr_stb;
  // verilog_format: on


  // reset release
  zr_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_sync_n (rst_sync_n)
  );

  // host port, shadow bank and commit sequencer
  zr_csr u_csr (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .irq           (irq),
      .csr_sb        (csr_sb),
      .csr_fmt       (csr_fmt),
      .csr_dc_en     (csr_dc_en),
      .csr_dc_shift  (csr_dc_shift),
      .csr_gs_en     (csr_gs_en),
      .csr_gs_frz    (csr_gs_frz),
      .csr_gs_blk    (csr_gs_blk),
      .csr_gs_step   (csr_gs_step),
      .csr_gs_pwr    (csr_gs_pwr),
      .csr_gain_xi   (csr_gain_xi),
      .csr_gain_xq   (csr_gain_xq),
      .csr_gain_yi   (csr_gain_yi),
      .csr_gain_yq   (csr_gain_yq),
      .csr_skew_x    (csr_skew_x),
      .csr_skew_y    (csr_skew_y),
      .csr_tr_en     (csr_tr_en),
      .csr_tr_kp     (csr_tr_kp),
      .csr_tr_ki     (csr_tr_ki),
      .csr_tr_dly    (csr_tr_dly),
      .csr_tr_ivl    (csr_tr_ivl),
      .csr_tr_gkp    (csr_tr_gkp),
      .csr_tr_gki    (csr_tr_gki),
      .csr_cma_beats (csr_cma_beats),
      .csr_cma_r2    (csr_cma_r2),
      .csr_qpsk_r2   (csr_qpsk_r2),
      .csr_qam_r2a   (csr_qam_r2a),
      .csr_qam_r2b   (csr_qam_r2b),
      .csr_qam_r2c   (csr_qam_r2c),
      .csr_qam_thr_lo(csr_qam_thr_lo),
      .csr_qam_thr_hi(csr_qam_thr_hi),
      .csr_upd_msel  (csr_upd_msel),
      .csr_upd_step  (csr_upd_step),
      .csr_upd_freeze(csr_upd_freeze),
      .csr_upd_leak  (csr_upd_leak),
      .csr_upd_spike (csr_upd_spike),
      .csr_amp_shift (csr_amp_shift),
      .csr_amp_qam   (csr_amp_qam),
      .csr_amp_qpsk  (csr_amp_qpsk),
      .csr_rung_beats(csr_rung_beats),
      .csr_upd_start (csr_upd_start),
      .csr_foe_en    (csr_foe_en),
      .csr_foe_avg   (csr_foe_avg),
      .csr_foe_alpha (csr_foe_alpha),
      .csr_cpr_en    (csr_cpr_en),
      .csr_slip_thr  (csr_slip_thr),
      .csr_llr_scale (csr_llr_scale),
      .csr_snap      (csr_snap),
      .csr_tap_addr  (csr_tap_addr),
      .csr_tap_we    (csr_tap_we),
      .csr_tap_wdata (csr_tap_wdata),
      .upd_tap_rdata (upd_tap_rdata),
      .upd_snap_seq  (upd_snap_seq),
      .upd_epoch     (upd_epoch),
      .upd_sat_cnt   (upd_sat_cnt),
      .fe_pow        (fe_pow),
      .fe_sat        (fe_sat),
      .fe_sb         (fe_sb),
      .tr_sat        (tr_sat),
      .tr_fine       (tr_fine),
      .err_rde       (err_rde),
      .foe_freq      (foe_freq),
      .cpr_slip_cnt  (cpr_slip_cnt),
      .cpr_slip_idx  (cpr_slip_idx),
      .dmap_sb       (dmap_sb),
      // verilog_format: off
      .csr_llr_auto(csr_llr_auto),
      .csr_mon_blk(csr_mon_blk),
      .csr_mon_los_en(csr_mon_los_en),
      .csr_mon_sing_en(csr_mon_sing_en),
      .csr_mon_lock_n(csr_mon_lock_n),
      .csr_mon_unlock_n(csr_mon_unlock_n),
      .csr_mon_los_lo(csr_mon_los_lo),
      .csr_mon_los_hi(csr_mon_los_hi),
      .csr_mon_los_on(csr_mon_los_on),
      .csr_mon_los_off(csr_mon_los_off),
      .csr_mon_eq_thr(csr_mon_eq_thr),
      .csr_mon_slip_max(csr_mon_slip_max),
      .csr_mon_tr_thr(csr_mon_tr_thr),
      .csr_mon_sing_thr(csr_mon_sing_thr),
      .csr_mon_sing_hold(csr_mon_sing_hold),
      .csr_mon_llr_gain(csr_mon_llr_gain),
      .mon_llr_scale(mon_llr_scale),
      .mon_los(mon_los),
      .mon_sing_req(mon_sing_req),
      .mon_snr_x(mon_snr_x),
      .mon_snr_y(mon_snr_y),
      .mon_err_pow_x(mon_err_pow_x),
      .mon_err_pow_y(mon_err_pow_y),
      .mon_sig_pow_x(mon_sig_pow_x),
      .mon_sig_pow_y(mon_sig_pow_y),
      .mon_tr_act(mon_tr_act),
      .mon_blk_slips(mon_blk_slips),
      .mon_snr_seq(mon_snr_seq),
      .mon_eq_lock(mon_eq_lock),
      .mon_car_lock(mon_car_lock),
      .mon_tim_lock(mon_tim_lock),
      .mon_sing_hold(mon_sing_hold),
      .mon_snr_stb(mon_snr_stb)
      // verilog_format: on
  );

  // front end
  zr_fe u_fe (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .adc_xi      (adc_xi),
      .adc_xq      (adc_xq),
      .adc_yi      (adc_yi),
      .adc_yq      (adc_yq),
      .csr_sb      (csr_sb),
      .csr_dc_en   (csr_dc_en),
      .csr_dc_shift(csr_dc_shift),
      .csr_gs_en   (csr_gs_en),
      .csr_gs_frz  (csr_gs_frz),
      .csr_gs_blk  (csr_gs_blk),
      .csr_gs_step (csr_gs_step),
      .csr_gs_pwr  (csr_gs_pwr),
      .csr_gain_xi (csr_gain_xi),
      .csr_gain_xq (csr_gain_xq),
      .csr_gain_yi (csr_gain_yi),
      .csr_gain_yq (csr_gain_yq),
      .csr_skew_x  (csr_skew_x),
      .csr_skew_y  (csr_skew_y),
      .fe_xi       (fe_xi),
      .fe_xq       (fe_xq),
      .fe_yi       (fe_yi),
      .fe_yq       (fe_yq),
      .fe_sb       (fe_sb),
      .fe_pow      (fe_pow),
      .fe_sat      (fe_sat),
      .fe_dual_xi  (fe_dual_xi),
      .fe_dual_xq  (fe_dual_xq),
      .fe_dual_yi  (fe_dual_yi),
      .fe_dual_yq  (fe_dual_yq)
  );

  // timing recovery
  zr_tr u_tr (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .fe_xi       (fe_xi),
      .fe_xq       (fe_xq),
      .fe_yi       (fe_yi),
      .fe_yq       (fe_yq),
      .fe_sb       (fe_sb),
      .csr_tr_en   (csr_tr_en),
      .csr_tr_kp   (csr_tr_kp),
      .csr_tr_ki   (csr_tr_ki),
      .csr_tr_dly  (csr_tr_dly),
      .csr_tr_ivl  (csr_tr_ivl),
      .csr_tr_gkp  (csr_tr_gkp),
      .csr_tr_gki  (csr_tr_gki),
      .mon_tim_lock(mon_tim_lock),
      .tr_xi       (tr_xi),
      .tr_xq       (tr_xq),
      .tr_yi       (tr_yi),
      .tr_yq       (tr_yq),
      .tr_sb       (tr_sb),
      .tr_sat      (tr_sat),
      .tr_fine     (tr_fine),
      .syn_phase   (syn_phase),
      .syn_stb     (syn_stb),
      .fe_dual_xi  (fe_dual_xi),
      .fe_dual_xq  (fe_dual_xq),
      .fe_dual_yi  (fe_dual_yi),
      .fe_dual_yq  (fe_dual_yq),
      .tr_dual_xi  (tr_dual_xi),
      .tr_dual_xq  (tr_dual_xq),
      .tr_dual_yi  (tr_dual_yi),
      .tr_dual_yq  (tr_dual_yq)
  );

  // overlapped window
  zr_win u_win (
      .clk   (clk),
      .rst_n (rst_sync_n),
      .tr_xi (tr_xi),
      .tr_xq (tr_xq),
      .tr_yi (tr_yi),
      .tr_yq (tr_yq),
      .tr_sb (tr_sb),
      .win_xi(win_xi),
      .win_xq(win_xq),
      .win_yi(win_yi),
      .win_yq(win_yq),
      .win_sb(win_sb),
      .tr_dual_xi(tr_dual_xi),
      .tr_dual_xq(tr_dual_xq),
      .tr_dual_yi(tr_dual_yi),
      .tr_dual_yq(tr_dual_yq),
      .win_alt_xi(win_alt_xi),
      .win_alt_xq(win_alt_xq),
      .win_alt_yi(win_alt_yi),
      .win_alt_yq(win_alt_yq),
      .win_lane_xi(win_lane_xi),
      .win_lane_xq(win_lane_xq),
      .win_lane_yi(win_lane_yi),
      .win_lane_yq(win_lane_yq)
  );

  // equalizer
  zr_mimo u_mimo (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .win_lane_xi (win_lane_xi),
      .win_lane_xq (win_lane_xq),
      .win_lane_yi (win_lane_yi),
      .win_lane_yq (win_lane_yq),
      .win_sb      (win_sb),
      .upd_taps    (upd_taps),
      .upd_taps_ep (upd_taps_ep),
      .upd_taps_pre(upd_taps_pre),
      .upd_taps_off(upd_taps_off),
      .mimo_xi     (mimo_xi),
      .mimo_xq     (mimo_xq),
      .mimo_yi     (mimo_yi),
      .mimo_yq     (mimo_yq),
      .mimo_sb     (mimo_sb),
      .mimo_ep     (mimo_ep)
  );

  // equalizer error
  zr_err u_err (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .mimo_xi        (mimo_xi),
      .mimo_xq        (mimo_xq),
      .mimo_yi        (mimo_yi),
      .mimo_yq        (mimo_yq),
      .mimo_sb        (mimo_sb),
      .mimo_ep        (mimo_ep),
      .csr_fmt        (csr_fmt),
      .csr_cma_beats  (csr_cma_beats),
      .csr_cma_r2     (csr_cma_r2),
      .csr_qpsk_r2    (csr_qpsk_r2),
      .csr_qam_r2a    (csr_qam_r2a),
      .csr_qam_r2b    (csr_qam_r2b),
      .csr_qam_r2c    (csr_qam_r2c),
      .csr_qam_thr_lo (csr_qam_thr_lo),
      .csr_qam_thr_hi (csr_qam_thr_hi),
      .csr_amp_shift  (csr_amp_shift),
      .csr_amp_qam    (csr_amp_qam),
      .csr_amp_qpsk   (csr_amp_qpsk),
      .csr_rung_beats (csr_rung_beats),
      .err_xi         (err_xi),
      .err_xq         (err_xq),
      .err_yi         (err_yi),
      .err_yq         (err_yq),
      .err_sb         (err_sb),
      .err_ep         (err_ep),
      .err_rde        (err_rde),
      .upd_reinit_done(upd_reinit_done),
      .err_rung       (err_rung)
  );

  // tap register and update
  zr_upd u_upd (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .csr_sb         (csr_sb),
      .win_xi         (win_xi),
      .win_xq         (win_xq),
      .win_yi         (win_yi),
      .win_yq         (win_yq),
      .win_sb         (win_sb),
      .win_alt_xi     (win_alt_xi),
      .win_alt_xq     (win_alt_xq),
      .win_alt_yi     (win_alt_yi),
      .win_alt_yq     (win_alt_yq),
      .err_xi         (err_xi),
      .err_xq         (err_xq),
      .err_yi         (err_yi),
      .err_yq         (err_yq),
      .err_sb         (err_sb),
      .err_ep         (err_ep),
      .err_rung       (err_rung),
      .csr_upd_msel   (csr_upd_msel),
      .csr_upd_step   (csr_upd_step),
      .csr_upd_start  (csr_upd_start),
      .csr_upd_freeze (csr_upd_freeze),
      .csr_upd_leak   (csr_upd_leak),
      .csr_upd_spike  (csr_upd_spike),
      .csr_snap       (csr_snap),
      .csr_tap_addr   (csr_tap_addr),
      .csr_tap_we     (csr_tap_we),
      .csr_tap_wdata  (csr_tap_wdata),
      .upd_taps       (upd_taps),
      .upd_taps_ep    (upd_taps_ep),
      .upd_taps_pre   (upd_taps_pre),
      .upd_taps_off   (upd_taps_off),
      .upd_tap_rdata  (upd_tap_rdata),
      .upd_snap_seq   (upd_snap_seq),
      .upd_epoch      (upd_epoch),
      .upd_sat_cnt    (upd_sat_cnt),
      .mon_sing_req   (mon_sing_req),
      .upd_reinit_busy(upd_reinit_busy),
      .upd_reinit_done(upd_reinit_done),
      .upd_reinit_sat (upd_reinit_sat)
  );

  // frequency offset
  zr_foe u_foe (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .mimo_xi      (mimo_xi),
      .mimo_xq      (mimo_xq),
      .mimo_yi      (mimo_yi),
      .mimo_yq      (mimo_yq),
      .mimo_sb      (mimo_sb),
      .err_sb       (err_sb),
      .err_rde      (err_rde),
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

  // carrier phase
  zr_cpr u_cpr (
      .clk         (clk),
      .rst_n       (rst_sync_n),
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

  // decisions and LLRs
  zr_dmap u_dmap (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .cpr_xi           (cpr_xi),
      .cpr_xq           (cpr_xq),
      .cpr_yi           (cpr_yi),
      .cpr_yq           (cpr_yq),
      .cpr_sb           (cpr_sb),
      .csr_fmt          (csr_fmt),
      .csr_llr_scale    (csr_llr_scale),
      .csr_llr_auto     (csr_llr_auto),
      .mon_llr_scale    (mon_llr_scale),
      .mon_llr_scale_cmt(mon_llr_scale_cmt),
      .fec_vld          (fec_vld),
      .fec_idx          (fec_idx),
      .fec_x_hard       (fec_x_hard),
      .fec_x_llr        (fec_x_llr),
      .fec_y_hard       (fec_y_hard),
      .fec_y_llr        (fec_y_llr),
      .dmap_sb          (dmap_sb)
  );

  // monitor
  zr_mon u_mon (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .csr_sb           (csr_sb),
      .fe_pow           (fe_pow),
      .fe_sb            (fe_sb),
      .tr_fine          (tr_fine),
      .tr_sat           (tr_sat),
      .tr_sb            (tr_sb),
      .mimo_xi          (mimo_xi),
      .mimo_xq          (mimo_xq),
      .mimo_yi          (mimo_yi),
      .mimo_yq          (mimo_yq),
      .mimo_sb          (mimo_sb),
      .cpr_xi           (cpr_xi),
      .cpr_xq           (cpr_xq),
      .cpr_yi           (cpr_yi),
      .cpr_yq           (cpr_yq),
      .cpr_sb           (cpr_sb),
      .cpr_slip_cnt     (cpr_slip_cnt),
      .csr_fmt          (csr_fmt),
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
      .mon_llr_scale_cmt(mon_llr_scale_cmt),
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

endmodule
