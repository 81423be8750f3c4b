// Host port and register decode

module zr_csr (
    clk,
    rst_n,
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
    irq,
    csr_sb,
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
    csr_snap,
    csr_tap_addr,
    csr_tap_we,
    csr_tap_wdata,
    upd_tap_rdata,
    upd_snap_seq,
    upd_epoch,
    upd_sat_cnt,
    fe_pow,
    fe_sat,
    fe_sb,
    tr_sat,
    tr_fine,
    err_rde,
    foe_freq,
    cpr_slip_cnt,
    cpr_slip_idx,
    dmap_sb,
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
    csr_mon_llr_gain,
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

  // Bus and word address
  localparam integer DATA_W = 32;
  localparam integer HALF_W = 32;
  localparam integer WORD_W = 10;
  localparam integer TAP_INDEX_W = 7;
  localparam integer TAP_DATA_W = 32;
  localparam integer SEQ_W = 16;
  localparam integer CNT_IN_W = 8;
  localparam integer FINE_W = 16;

  // Register word addresses
  localparam [WORD_W-1:0] REG_ID = 10'h000;
  localparam [WORD_W-1:0] REG_CONFIG = 10'h001;
  localparam [WORD_W-1:0] REG_CMD = 10'h004;
  localparam [WORD_W-1:0] REG_CMT_CTRL = 10'h005;
  localparam [WORD_W-1:0] REG_CMT_IDX_LO = 10'h006;
  localparam [WORD_W-1:0] REG_CMT_IDX_HI = 10'h007;
  localparam [WORD_W-1:0] REG_STATUS = 10'h008;
  localparam [WORD_W-1:0] REG_INDEX_LO = 10'h009;
  localparam [WORD_W-1:0] REG_INDEX_HI = 10'h00A;
  localparam [WORD_W-1:0] REG_INT_STATUS = 10'h00C;
  localparam [WORD_W-1:0] REG_INT_ENABLE = 10'h00D;
  localparam [WORD_W-1:0] REG_CNT_TAP_SAT = 10'h080;
  localparam [WORD_W-1:0] REG_CNT_TR_SAT = 10'h081;
  localparam [WORD_W-1:0] REG_CNT_SLIP = 10'h082;
  localparam [WORD_W-1:0] REG_SLIP_IDX_LO = 10'h084;
  localparam [WORD_W-1:0] REG_SLIP_IDX_HI = 10'h085;
  localparam [WORD_W-1:0] REG_FE_POW = 10'h086;
  localparam [WORD_W-1:0] REG_TR_FINE = 10'h087;
  localparam [WORD_W-1:0] REG_FOE_FREQ = 10'h088;
  localparam [WORD_W-1:0] REG_SNAP_SEQ = 10'h089;
  localparam [WORD_W-1:0] REG_TAP_EPOCH = 10'h08A;
  localparam [WORD_W-1:0] REG_CNT_FE_SAT = 10'h08B;
  localparam [WORD_W-TAP_INDEX_W-1:0] TAP_PAGE = 3'b100;

  // Register kinds
  localparam integer KIND_W = 3;
  localparam [KIND_W-1:0] KIND_RO = 3'd0;
  localparam [KIND_W-1:0] KIND_RW = 3'd1;
  localparam [KIND_W-1:0] KIND_SHADOW = 3'd2;
  localparam [KIND_W-1:0] KIND_W1C = 3'd3;
  localparam [KIND_W-1:0] KIND_WO = 3'd4;
  localparam [KIND_W-1:0] KIND_TAP = 3'd5;

  // Field positions
  localparam integer CMD_REACQ = 0;
  localparam integer CMD_SNAP = 1;
  localparam integer CMD_CNT_CLR = 2;
  localparam integer CTRL_ARM = 0;
  localparam integer CTRL_CANCEL = 1;
  localparam integer CTRL_PRE = 2;
  localparam integer CTRL_NEXT = 3;
  localparam integer CONFIG_UPD_LSB = 8;

  // Interrupt bits
  localparam integer INT_W = 14;
  localparam integer INT_CMT_DONE = 0;
  localparam integer INT_CMT_FAIL = 1;
  localparam integer INT_TAP_SAT = 2;
  localparam integer INT_TR_SAT = 3;
  localparam integer INT_SLIP = 4;
  localparam integer INT_FE_SAT = 13;
  localparam integer INT_MON_LSB = 5;
  localparam integer INT_MON_W = 6;

  // Interrupt bits that exist, bits 11 and 12 are reserved
  localparam [INT_W-1:0] INT_USED = 14'h27FF;
  localparam integer STAT_LSB = 9;
  localparam integer STAT_W = 5;
  localparam integer ACT_W = 16;

  // Constants
  localparam [DATA_W-1:0] ID_VALUE = 32'h5A52_0100;
  localparam [7:0] CONFIG_LANES = ZR_LANES[7:0];
  localparam [7:0] CONFIG_UPD_LANES = ZR_UPD_LANES[7:0];
  localparam [TAP_INDEX_W-1:0] TAP_WORDS = ZR_NCOEF[TAP_INDEX_W-1:0];
  localparam [HALF_W-1:0] COUNT_FULL = {HALF_W{1'b1}};

  input wire clk;
  input wire rst_n;

  // APB4
  input wire psel;
  input wire penable;
  input wire pwrite;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [11:0] paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DATA_W-1:0] pwdata;
  input wire [3:0] pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire pready;
  output wire [DATA_W-1:0] prdata;
  output wire pslverr;
  output wire irq;

  // Sideband and settings
  output wire [ZR_SB_W-1:0] csr_sb;
  output wire csr_fmt;
  output wire csr_dc_en;
  output wire [ZR_DC_SHIFT_W-1:0] csr_dc_shift;
  output wire csr_gs_en;
  output wire csr_gs_frz;
  output wire [ZR_GS_BLK_W-1:0] csr_gs_blk;
  output wire [ZR_GS_STEP_W-1:0] csr_gs_step;
  output wire [ZR_GS_PWR_W-1:0] csr_gs_pwr;
  output wire [ZR_GAIN_W-1:0] csr_gain_xi;
  output wire [ZR_GAIN_W-1:0] csr_gain_xq;
  output wire [ZR_GAIN_W-1:0] csr_gain_yi;
  output wire [ZR_GAIN_W-1:0] csr_gain_yq;
  output wire [ZR_SKEW_W-1:0] csr_skew_x;
  output wire [ZR_SKEW_W-1:0] csr_skew_y;
  output wire csr_tr_en;
  output wire [ZR_TR_KP_W-1:0] csr_tr_kp;
  output wire [ZR_TR_KI_W-1:0] csr_tr_ki;
  output wire [ZR_TR_GEAR_W-1:0] csr_tr_gkp;
  output wire [ZR_TR_GEAR_W-1:0] csr_tr_gki;
  output wire [ZR_TR_DLY_W-1:0] csr_tr_dly;
  output wire [ZR_TR_IVL_W-1:0] csr_tr_ivl;
  output wire [ZR_CMA_BEATS_W-1:0] csr_cma_beats;
  output wire [ZR_R2_W-1:0] csr_cma_r2;
  output wire [ZR_R2_W-1:0] csr_qpsk_r2;
  output wire [ZR_R2_W-1:0] csr_qam_r2a;
  output wire [ZR_R2_W-1:0] csr_qam_r2b;
  output wire [ZR_R2_W-1:0] csr_qam_r2c;
  output wire [ZR_R2_W-1:0] csr_qam_thr_lo;
  output wire [ZR_R2_W-1:0] csr_qam_thr_hi;
  output wire [ZR_MSEL_W-1:0] csr_upd_msel;
  output wire [ZR_STEP_W-1:0] csr_upd_step;
  output wire [ZR_NFILT-1:0] csr_upd_freeze;
  output wire [ZR_LEAK_W-1:0] csr_upd_leak;
  output wire [ZR_TAP_W-1:0] csr_upd_spike;
  output wire [ZR_AMP_SHIFT_W-1:0] csr_amp_shift;
  output wire [ZR_AMP_TGT_W-1:0] csr_amp_qam;
  output wire [ZR_AMP_TGT_W-1:0] csr_amp_qpsk;
  output wire [ZR_RUNG_BEATS_W-1:0] csr_rung_beats;
  output wire [ZR_STEP_W-1:0] csr_upd_start;
  output wire csr_foe_en;
  output wire [ZR_FOE_AVG_W-1:0] csr_foe_avg;
  output wire [ZR_FOE_ALPHA_W-1:0] csr_foe_alpha;
  output wire csr_cpr_en;
  output wire [ZR_SLIP_THR_W-1:0] csr_slip_thr;
  output wire [ZR_LLR_SCALE_W-1:0] csr_llr_scale;

  // Tap window and readouts
  output wire csr_snap;
  output wire [TAP_INDEX_W-1:0] csr_tap_addr;
  output wire csr_tap_we;
  output wire [TAP_DATA_W-1:0] csr_tap_wdata;
  input wire [TAP_DATA_W-1:0] upd_tap_rdata;
  input wire [SEQ_W-1:0] upd_snap_seq;
  input wire [ZR_EPOCH_W-1:0] upd_epoch;
  input wire [CNT_IN_W-1:0] upd_sat_cnt;
  input wire [ZR_POW_W-1:0] fe_pow;
  input wire [ZR_FE_SAT_W-1:0] fe_sat;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ZR_SB_W-1:0] fe_sb;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire tr_sat;
  input wire [FINE_W-1:0] tr_fine;
  input wire err_rde;
  input wire [ZR_FOE_FREQ_W-1:0] foe_freq;
  input wire [CNT_IN_W-1:0] cpr_slip_cnt;
  input wire [ZR_IDX_W-1:0] cpr_slip_idx;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ZR_SB_W-1:0] dmap_sb;
  /* verilator lint_on UNUSEDSIGNAL */

  // Monitor settings and readouts
  output wire csr_llr_auto;
  output wire [ZR_MON_BLK_W-1:0] csr_mon_blk;
  output wire csr_mon_los_en;
  output wire csr_mon_sing_en;
  output wire [ZR_MON_CNT_W-1:0] csr_mon_lock_n;
  output wire [ZR_MON_CNT_W-1:0] csr_mon_unlock_n;
  output wire [ZR_MON_THR_W-1:0] csr_mon_los_lo;
  output wire [ZR_MON_THR_W-1:0] csr_mon_los_hi;
  output wire [ZR_MON_BEATS_W-1:0] csr_mon_los_on;
  output wire [ZR_MON_BEATS_W-1:0] csr_mon_los_off;
  output wire [ZR_MON_RATIO_W-1:0] csr_mon_eq_thr;
  output wire [ZR_MON_RATIO_W-1:0] csr_mon_slip_max;
  output wire [ZR_MON_THR_W-1:0] csr_mon_tr_thr;
  output wire [ZR_MON_RATIO_W-1:0] csr_mon_sing_thr;
  output wire [ZR_MON_BEATS_W-1:0] csr_mon_sing_hold;
  output wire [ZR_MON_RATIO_W-1:0] csr_mon_llr_gain;
  input wire [ZR_LLR_SCALE_W-1:0] mon_llr_scale;
  input wire mon_los;
  input wire mon_sing_req;
  input wire [ZR_MON_SNR_W-1:0] mon_snr_x;
  input wire [ZR_MON_SNR_W-1:0] mon_snr_y;
  input wire [ZR_MON_POW_W-1:0] mon_err_pow_x;
  input wire [ZR_MON_POW_W-1:0] mon_err_pow_y;
  input wire [ZR_MON_POW_W-1:0] mon_sig_pow_x;
  input wire [ZR_MON_POW_W-1:0] mon_sig_pow_y;
  input wire [ACT_W-1:0] mon_tr_act;
  input wire [ACT_W-1:0] mon_blk_slips;
  input wire [ZR_MON_SNR_W-1:0] mon_snr_seq;
  input wire mon_eq_lock;
  input wire mon_car_lock;
  input wire mon_tim_lock;
  input wire mon_sing_hold;
  input wire mon_snr_stb;

  // Transfer state
  reg                   ready_q;
  reg  [    WORD_W-1:0] addr_q;
  wire                  access;
  wire                  write_access;
  wire                  read_access;
  wire                  tap_page;
  wire [    DATA_W-1:0] byte_mask;
  wire [    DATA_W-1:0] write_word;

  // Decode results
  reg  [    DATA_W-1:0] read_word;
  reg  [    KIND_W-1:0] kind;
  reg                   mapped;
  wire                  msel_bad;
  wire                  ctrl_write;
  wire                  arm_cmd;
  wire                  cancel_cmd;
  wire                  ctrl_both;
  wire                  ctrl_bad;
  wire                  refuse;
  wire                  write_ok;
  wire                  read_ok;
  wire                  cmd_write;

  // Commit sequencer
  wire                  arm_ok;
  wire                  cancel_ok;
  wire                  seq_done;
  wire                  seq_armed;
  wire                  seq_marked;
  wire                  seq_pre;
  wire                  locked;
  wire [  ZR_IDX_W-1:0] in_idx;
  wire [  ZR_IDX_W-1:0] lead_idx;
  wire                  arm_take;

  // Shadow bank
  wire                  bank_hit;
  wire [    DATA_W-1:0] bank_word;
  reg  [    HALF_W-1:0] cmt_idx_lo_q;
  reg  [    HALF_W-1:0] cmt_idx_hi_q;

  // Status, interrupt, counters and latches
  reg                   done_q;
  reg                   arm_refused_q;
  reg                   cancel_refused_q;
  reg  [     INT_W-1:0] int_status_q;
  reg  [     INT_W-1:0] int_enable_q;
  wire [     INT_W-1:0] int_set;
  wire                  int_write;
  wire [     INT_W-1:0] int_clear;
  reg                   irq_q;
  reg  [    HALF_W-1:0] tap_sat_count_q;
  reg  [    HALF_W-1:0] tr_sat_count_q;
  reg  [    HALF_W-1:0] slip_count_q;
  wire [      HALF_W:0] tap_sat_sum;
  wire [      HALF_W:0] tr_sat_sum;
  wire [      HALF_W:0] slip_sum;
  wire [  CNT_IN_W-1:0] locked_slips;
  reg                   car_lock_q;
  reg                   car_acquired_q;
  wire                  count_clear;
  reg  [    HALF_W-1:0] index_hi_latch_q;
  reg  [    HALF_W-1:0] slip_hi_latch_q;
  reg  [  ZR_POW_W-1:0] fe_pow_q;
  reg  [    HALF_W-1:0] fe_sat_count_q;
  wire [      HALF_W:0] fe_sat_sum;
  reg                   snap_q;
  reg                   tap_we_q;
  reg  [TAP_DATA_W-1:0] tap_wdata_q;

  // Monitor registers
  wire                  mon_hit;
  wire                  mon_shadow;
  wire [    DATA_W-1:0] mon_word;
  wire [ INT_MON_W-1:0] mon_int_set;
  wire [    STAT_W-1:0] mon_status;

  // Raise ready and capture the address
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      addr_q  <= {WORD_W{1'b0}};
    end else begin
      ready_q <= 1'b1;
      if (psel) begin
        addr_q <= paddr[11:2];
      end
    end
  end

  // The address is taken from the setup phase, so decode and the tap read
  // path start from a register. The access phase repeats the same paddr.
  assign access = psel && penable && ready_q;
  assign write_access = access && pwrite;
  assign read_access = access && !pwrite;
  assign tap_page = (addr_q[WORD_W-1:TAP_INDEX_W] == TAP_PAGE);

  // Merge the write strobes
  assign byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  assign write_word = (read_word & ~byte_mask) | (pwdata & byte_mask);

  // Decode the address and select read data
  always @* begin
    read_word = {DATA_W{1'b0}};
    kind      = KIND_RO;
    mapped    = 1'b1;
    case (addr_q)
      REG_ID: begin
        read_word = ID_VALUE;
      end
      REG_CONFIG: begin
        read_word[7:0] = CONFIG_LANES;
        read_word[CONFIG_UPD_LSB+:8] = CONFIG_UPD_LANES;
      end
      REG_CMD: begin
        kind = KIND_WO;
      end
      REG_CMT_CTRL: begin
        kind = KIND_WO;
      end
      REG_CMT_IDX_LO: begin
        kind      = KIND_SHADOW;
        read_word = cmt_idx_lo_q;
      end
      REG_CMT_IDX_HI: begin
        kind      = KIND_SHADOW;
        read_word = cmt_idx_hi_q;
      end
      REG_STATUS: begin
        read_word[0] = seq_armed;
        read_word[1] = seq_marked;
        read_word[2] = locked;
        read_word[3] = done_q;
        read_word[4] = arm_refused_q;
        read_word[5] = cancel_refused_q;
        read_word[6] = seq_pre;
        read_word[8] = err_rde;
        read_word[STAT_LSB+:STAT_W] = mon_status;
      end
      REG_INDEX_LO: begin
        read_word = in_idx[HALF_W-1:0];
      end
      REG_INDEX_HI: begin
        read_word = index_hi_latch_q;
      end
      REG_INT_STATUS: begin
        kind                 = KIND_W1C;
        read_word[INT_W-1:0] = int_status_q;
      end
      REG_INT_ENABLE: begin
        kind                 = KIND_RW;
        read_word[INT_W-1:0] = int_enable_q;
      end
      REG_CNT_TAP_SAT: begin
        read_word = tap_sat_count_q;
      end
      REG_CNT_TR_SAT: begin
        read_word = tr_sat_count_q;
      end
      REG_CNT_SLIP: begin
        read_word = slip_count_q;
      end
      REG_SLIP_IDX_LO: begin
        read_word = cpr_slip_idx[HALF_W-1:0];
      end
      REG_SLIP_IDX_HI: begin
        read_word = slip_hi_latch_q;
      end
      REG_FE_POW: begin
        read_word[ZR_POW_W-1:0] = fe_pow_q;
      end
      REG_TR_FINE: begin
        read_word[FINE_W-1:0] = tr_fine;
      end
      REG_FOE_FREQ: begin
        read_word[ZR_FOE_FREQ_W-1:0] = foe_freq;
      end
      REG_SNAP_SEQ: begin
        read_word[SEQ_W-1:0] = upd_snap_seq;
      end
      REG_TAP_EPOCH: begin
        read_word[ZR_EPOCH_W-1:0] = upd_epoch;
      end
      REG_CNT_FE_SAT: begin
        read_word = fe_sat_count_q;
      end
      default: begin
        if (bank_hit) begin
          kind      = KIND_SHADOW;
          read_word = bank_word;
        end else if (mon_hit) begin
          kind      = mon_shadow ? KIND_SHADOW : KIND_RO;
          read_word = mon_word;
        end else if (tap_page && (addr_q[TAP_INDEX_W-1:0] < TAP_WORDS)) begin
          kind      = KIND_TAP;
          read_word = upd_tap_rdata;
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // Split the commit control request
  assign ctrl_write = write_access && (addr_q == REG_CMT_CTRL) && pstrb[0];
  assign ctrl_both = pwdata[CTRL_ARM] && pwdata[CTRL_CANCEL];
  assign arm_cmd = ctrl_write && pwdata[CTRL_ARM] && !pwdata[CTRL_CANCEL];
  assign cancel_cmd = ctrl_write && pwdata[CTRL_CANCEL] && !pwdata[CTRL_ARM];
  assign ctrl_bad = ctrl_write && (ctrl_both
      || (pwdata[CTRL_ARM] && !arm_ok)
      || (pwdata[CTRL_CANCEL] && !cancel_ok));

  // Refuse bad transfers
  assign refuse = !mapped
      || (pwrite && (kind == KIND_RO))
      || (pwrite && (kind == KIND_SHADOW) && locked)
      || (pwrite && (kind == KIND_TAP) && (locked || (pstrb != 4'hF)))
      || (pwrite && msel_bad)
      || ctrl_bad;

  assign write_ok = write_access && !refuse;
  assign read_ok = read_access && !refuse;
  assign cmd_write = write_ok && (addr_q == REG_CMD) && pstrb[0];

  assign pready = ready_q;
  assign pslverr = access && refuse;
  assign prdata = mapped ? read_word : {DATA_W{1'b0}};

  // Commit sequencer
  zr_csr_seq u_seq (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmt_idx   ({cmt_idx_hi_q, cmt_idx_lo_q}),
      .arm_req   (arm_cmd),
      .arm_pre   (pwdata[CTRL_PRE]),
      .arm_next  (pwdata[CTRL_NEXT]),
      .cancel_req(cancel_cmd),
      .reacq_req ((cmd_write && pwdata[CMD_REACQ]) || mon_los),
      .drain_mark(dmap_sb[ZR_SB_VLD] && dmap_sb[ZR_SB_CMT]),
      .arm_ok    (arm_ok),
      .cancel_ok (cancel_ok),
      .done      (seq_done),
      .armed     (seq_armed),
      .marked    (seq_marked),
      .pre_flag  (seq_pre),
      .in_idx    (in_idx),
      .lead_idx  (lead_idx),
      .csr_sb    (csr_sb)
  );

  assign locked   = seq_armed || seq_marked;
  assign arm_take = arm_cmd && arm_ok;

  // Shadow settings
  zr_csr_bank u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .addr(addr_q),
      .write_en(write_ok),
      .write_data(pwdata),
      .write_mask(byte_mask),
      .bank_hit(bank_hit),
      .bank_word(bank_word),
      .msel_bad(msel_bad),
      .csr_fmt(csr_fmt),
      .csr_dc_en(csr_dc_en),
      .csr_dc_shift(csr_dc_shift),
      .csr_gs_en(csr_gs_en),
      .csr_gs_frz(csr_gs_frz),
      .csr_gs_blk(csr_gs_blk),
      .csr_gs_step(csr_gs_step),
      .csr_gs_pwr(csr_gs_pwr),
      .csr_gain_xi(csr_gain_xi),
      .csr_gain_xq(csr_gain_xq),
      .csr_gain_yi(csr_gain_yi),
      .csr_gain_yq(csr_gain_yq),
      .csr_skew_x(csr_skew_x),
      .csr_skew_y(csr_skew_y),
      .csr_tr_en(csr_tr_en),
      .csr_tr_kp(csr_tr_kp),
      .csr_tr_ki(csr_tr_ki),
      .csr_tr_gkp(csr_tr_gkp),
      .csr_tr_gki(csr_tr_gki),
      .csr_tr_dly(csr_tr_dly),
      .csr_tr_ivl(csr_tr_ivl),
      .csr_cma_beats(csr_cma_beats),
      .csr_cma_r2(csr_cma_r2),
      .csr_qpsk_r2(csr_qpsk_r2),
      .csr_qam_r2a(csr_qam_r2a),
      .csr_qam_r2b(csr_qam_r2b),
      .csr_qam_r2c(csr_qam_r2c),
      .csr_qam_thr_lo(csr_qam_thr_lo),
      .csr_qam_thr_hi(csr_qam_thr_hi),
      .csr_upd_msel(csr_upd_msel),
      .csr_upd_step(csr_upd_step),
      .csr_upd_freeze(csr_upd_freeze),
      .csr_upd_leak(csr_upd_leak),
      .csr_upd_spike(csr_upd_spike),
      .csr_amp_shift(csr_amp_shift),
      .csr_amp_qam(csr_amp_qam),
      .csr_amp_qpsk(csr_amp_qpsk),
      .csr_rung_beats(csr_rung_beats),
      .csr_upd_start(csr_upd_start),
      .csr_foe_en(csr_foe_en),
      .csr_foe_avg(csr_foe_avg),
      .csr_foe_alpha(csr_foe_alpha),
      .csr_cpr_en(csr_cpr_en),
      .csr_slip_thr(csr_slip_thr),
      .csr_llr_scale(csr_llr_scale),
      .csr_llr_auto(csr_llr_auto)
  );

  // Monitor settings, readouts and event counters
  zr_csr_mon u_mon (
      .clk              (clk),
      .rst_n            (rst_n),
      .addr             (addr_q),
      .write_en         (write_ok),
      .read_en          (read_ok),
      .write_data       (pwdata),
      .write_mask       (byte_mask),
      .csr_sb           (csr_sb),
      .dmap_sb          (dmap_sb),
      .mon_hit          (mon_hit),
      .mon_shadow       (mon_shadow),
      .mon_word         (mon_word),
      .mon_int_set      (mon_int_set),
      .mon_status       (mon_status),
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

  // Load the commit index from the host or from a next-boundary arm
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_idx_lo_q <= {HALF_W{1'b0}};
      cmt_idx_hi_q <= {HALF_W{1'b0}};
    end else if (arm_take && pwdata[CTRL_NEXT]) begin
      cmt_idx_lo_q <= lead_idx[HALF_W-1:0];
      cmt_idx_hi_q <= lead_idx[2*HALF_W-1:HALF_W];
    end else if (write_ok) begin
      if (addr_q == REG_CMT_IDX_LO) begin
        cmt_idx_lo_q <= write_word;
      end
      if (addr_q == REG_CMT_IDX_HI) begin
        cmt_idx_hi_q <= write_word;
      end
    end
  end

  // Track arm, cancel and done status
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q           <= 1'b0;
      arm_refused_q    <= 1'b0;
      cancel_refused_q <= 1'b0;
    end else begin
      if (seq_done) begin
        done_q <= 1'b1;
      end else if (arm_take) begin
        done_q <= 1'b0;
      end
      if (arm_cmd) begin
        arm_refused_q <= !arm_ok;
      end
      if (cancel_cmd) begin
        cancel_refused_q <= !cancel_ok;
      end
    end
  end

  // Take slips only once the carrier is acquired. The flag rises with the
  // lock and falls only with a reacquisition, so a later unlock still counts.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_lock_q <= 1'b0;
      car_acquired_q <= 1'b0;
    end else begin
      car_lock_q <= mon_car_lock;
      if (dmap_sb[ZR_SB_VLD] && dmap_sb[ZR_SB_REACQ]) begin
        car_acquired_q <= 1'b0;
      end else if (mon_car_lock && !car_lock_q) begin
        car_acquired_q <= 1'b1;
      end
    end
  end

  assign locked_slips = car_acquired_q ? cpr_slip_cnt : {CNT_IN_W{1'b0}};

  // Set and clear interrupts
  assign int_set[INT_CMT_DONE] = seq_done;
  assign int_set[INT_CMT_FAIL] = (arm_cmd && !arm_ok) || (cancel_cmd && cancel_ok);
  assign int_set[INT_TAP_SAT] = (upd_sat_cnt != {CNT_IN_W{1'b0}});
  assign int_set[INT_TR_SAT] = tr_sat;
  assign int_set[INT_SLIP] = (locked_slips != {CNT_IN_W{1'b0}});
  assign int_set[INT_MON_LSB+:INT_MON_W] = mon_int_set;
  assign int_set[INT_FE_SAT-1:INT_MON_LSB+INT_MON_W] =
      {(INT_FE_SAT - INT_MON_LSB - INT_MON_W) {1'b0}};
  assign int_set[INT_FE_SAT] = (fe_sat != {ZR_FE_SAT_W{1'b0}});
  assign int_write = write_ok && (addr_q == REG_INT_STATUS);
  assign int_clear = int_write ? (pwdata[INT_W-1:0] & byte_mask[INT_W-1:0]) : {INT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= {INT_W{1'b0}};
      int_enable_q <= {INT_W{1'b0}};
      irq_q        <= 1'b0;
    end else begin
      int_status_q <= (int_status_q & ~int_clear) | int_set;
      if (write_ok && (addr_q == REG_INT_ENABLE)) begin
        int_enable_q <= write_word[INT_W-1:0] & INT_USED;
      end
      irq_q <= |(int_status_q & int_enable_q);
    end
  end

  assign irq = irq_q;

  // Count with saturation
  assign count_clear = cmd_write && pwdata[CMD_CNT_CLR];
  assign tap_sat_sum = {1'b0, tap_sat_count_q} + {{(HALF_W + 1 - CNT_IN_W) {1'b0}}, upd_sat_cnt};
  assign tr_sat_sum = {1'b0, tr_sat_count_q} + {{HALF_W{1'b0}}, tr_sat};
  assign slip_sum = {1'b0, slip_count_q} + {{(HALF_W + 1 - CNT_IN_W) {1'b0}}, locked_slips};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_sat_count_q <= {HALF_W{1'b0}};
      tr_sat_count_q  <= {HALF_W{1'b0}};
      slip_count_q    <= {HALF_W{1'b0}};
    end else if (count_clear) begin
      tap_sat_count_q <= {HALF_W{1'b0}};
      tr_sat_count_q  <= {HALF_W{1'b0}};
      slip_count_q    <= {HALF_W{1'b0}};
    end else begin
      tap_sat_count_q <= tap_sat_sum[HALF_W] ? COUNT_FULL : tap_sat_sum[HALF_W-1:0];
      tr_sat_count_q  <= tr_sat_sum[HALF_W] ? COUNT_FULL : tr_sat_sum[HALF_W-1:0];
      slip_count_q    <= slip_sum[HALF_W] ? COUNT_FULL : slip_sum[HALF_W-1:0];
    end
  end

  // Count saturated front-end samples
  assign fe_sat_sum = {1'b0, fe_sat_count_q} + {{(HALF_W + 1 - ZR_FE_SAT_W) {1'b0}}, fe_sat};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_sat_count_q <= {HALF_W{1'b0}};
    end else if (count_clear) begin
      fe_sat_count_q <= {HALF_W{1'b0}};
    end else begin
      fe_sat_count_q <= fe_sat_sum[HALF_W] ? COUNT_FULL : fe_sat_sum[HALF_W-1:0];
    end
  end

  // Latch high words and capture fe_pow
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_hi_latch_q <= {HALF_W{1'b0}};
      slip_hi_latch_q  <= {HALF_W{1'b0}};
      fe_pow_q         <= {ZR_POW_W{1'b0}};
    end else begin
      if (read_ok && (addr_q == REG_INDEX_LO)) begin
        index_hi_latch_q <= in_idx[2*HALF_W-1:HALF_W];
      end
      if (read_ok && (addr_q == REG_SLIP_IDX_LO)) begin
        slip_hi_latch_q <= cpr_slip_idx[2*HALF_W-1:HALF_W];
      end
      if (fe_sb[ZR_SB_VLD]) begin
        fe_pow_q <= fe_pow;
      end
    end
  end

  // Pulse snapshot and tap writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_q      <= 1'b0;
      tap_we_q    <= 1'b0;
      tap_wdata_q <= {TAP_DATA_W{1'b0}};
    end else begin
      snap_q   <= cmd_write && pwdata[CMD_SNAP];
      tap_we_q <= write_ok && (kind == KIND_TAP);
      if (write_ok && (kind == KIND_TAP)) begin
        tap_wdata_q <= pwdata;
      end
    end
  end

  assign csr_snap = snap_q;
  assign csr_tap_addr = addr_q[TAP_INDEX_W-1:0];
  assign csr_tap_we = tap_we_q;
  assign csr_tap_wdata = tap_wdata_q;

endmodule
