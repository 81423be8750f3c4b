// Shadow settings bank

module zr_csr_bank (
    clk,
    rst_n,
    addr,
    write_en,
    write_data,
    write_mask,
    bank_hit,
    bank_word,
    msel_bad,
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
    csr_llr_auto
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer DATA_W = 32;
  localparam integer WORD_W = 10;

  // Register word addresses
  localparam [WORD_W-1:0] REG_MODE = 10'h040;
  localparam [WORD_W-1:0] REG_FE_CTRL = 10'h044;
  localparam [WORD_W-1:0] REG_FE_GAIN_X = 10'h045;
  localparam [WORD_W-1:0] REG_FE_GAIN_Y = 10'h046;
  localparam [WORD_W-1:0] REG_FE_SKEW = 10'h047;
  localparam [WORD_W-1:0] REG_TR_CTRL = 10'h048;
  localparam [WORD_W-1:0] REG_TR_SYN = 10'h049;
  localparam [WORD_W-1:0] REG_ERR_CMA_BEATS = 10'h04C;
  localparam [WORD_W-1:0] REG_ERR_CMA_R2 = 10'h04D;
  localparam [WORD_W-1:0] REG_ERR_QPSK_R2 = 10'h04E;
  localparam [WORD_W-1:0] REG_ERR_QAM_R2A = 10'h04F;
  localparam [WORD_W-1:0] REG_ERR_QAM_R2B = 10'h050;
  localparam [WORD_W-1:0] REG_ERR_QAM_R2C = 10'h051;
  localparam [WORD_W-1:0] REG_ERR_QAM_THR_LO = 10'h052;
  localparam [WORD_W-1:0] REG_ERR_QAM_THR_HI = 10'h053;
  localparam [WORD_W-1:0] REG_UPD_CTRL = 10'h058;
  localparam [WORD_W-1:0] REG_UPD_SPIKE = 10'h059;
  localparam [WORD_W-1:0] REG_ERR_AMP = 10'h054;
  localparam [WORD_W-1:0] REG_ERR_AMP_TGT = 10'h055;
  localparam [WORD_W-1:0] REG_ERR_LADDER = 10'h056;
  localparam [WORD_W-1:0] REG_UPD_LADDER = 10'h05A;
  localparam integer AMP_QPSK_LSB = 16;
  localparam [WORD_W-1:0] REG_FOE_CTRL = 10'h05C;
  localparam [WORD_W-1:0] REG_CPR_CTRL = 10'h060;
  localparam [WORD_W-1:0] REG_DMAP_CTRL = 10'h064;

  // Field positions
  localparam integer FE_DC_SHIFT_LSB = 8;
  localparam integer FE_GS_EN_BIT = 1;
  localparam integer FE_GS_FRZ_BIT = 2;
  localparam integer FE_GS_BLK_LSB = 12;
  localparam integer FE_GS_STEP_LSB = 16;
  localparam integer FE_GS_PWR_LSB = 20;
  localparam integer FE_GAIN_HI_LSB = 16;
  localparam integer FE_SKEW_Y_LSB = 8;
  localparam integer TR_KP_LSB = 8;
  localparam integer TR_KI_LSB = 16;
  localparam integer TR_GKP_LSB = 24;
  localparam integer TR_GKI_LSB = 28;
  localparam integer TR_IVL_LSB = 8;
  localparam integer UPD_STEP_LSB = 8;
  localparam integer UPD_FREEZE_LSB = 16;
  localparam integer UPD_LEAK_LSB = 24;
  localparam integer FOE_AVG_LSB = 8;
  localparam integer FOE_ALPHA_LSB = 16;
  localparam integer CPR_SLIP_THR_LSB = 8;
  localparam integer DMAP_LLR_AUTO = 8;


  // MSEL values allowed by the update-lane count
  localparam [(1<<ZR_MSEL_W)-1:0] MSEL_ALLOWED = {
    ZR_UPD_LANES >= 8, ZR_UPD_LANES >= 4, ZR_UPD_LANES >= 2, 1'b1
  };

  // Shadow reset values
  localparam [ZR_DC_SHIFT_W-1:0] RST_DC_SHIFT = ZR_RST_DC_SHIFT[ZR_DC_SHIFT_W-1:0];
  localparam [ZR_TR_KP_W-1:0] RST_TR_KP = ZR_RST_TR_KP[ZR_TR_KP_W-1:0];
  localparam [ZR_TR_KI_W-1:0] RST_TR_KI = ZR_RST_TR_KI[ZR_TR_KI_W-1:0];
  localparam [ZR_TR_GEAR_W-1:0] RST_TR_GKP = ZR_RST_TR_GEAR_KP[ZR_TR_GEAR_W-1:0];
  localparam [ZR_TR_GEAR_W-1:0] RST_TR_GKI = ZR_RST_TR_GEAR_KI[ZR_TR_GEAR_W-1:0];
  localparam [ZR_TR_DLY_W-1:0] RST_TR_DLY = ZR_RST_TR_DLY[ZR_TR_DLY_W-1:0];
  localparam [ZR_TR_IVL_W-1:0] RST_TR_IVL = ZR_RST_TR_IVL[ZR_TR_IVL_W-1:0];
  localparam [ZR_CMA_BEATS_W-1:0] RST_CMA_BEATS = ZR_RST_CMA_BEATS[ZR_CMA_BEATS_W-1:0];
  localparam [ZR_R2_W-1:0] RST_CMA_R2 = ZR_RST_CMA_R2[ZR_R2_W-1:0];
  localparam [ZR_R2_W-1:0] RST_QPSK_R2 = ZR_RST_QPSK_R2[ZR_R2_W-1:0];
  localparam [ZR_R2_W-1:0] RST_QAM_R2A = ZR_RST_QAM_R2A[ZR_R2_W-1:0];
  localparam [ZR_R2_W-1:0] RST_QAM_R2B = ZR_RST_QAM_R2B[ZR_R2_W-1:0];
  localparam [ZR_R2_W-1:0] RST_QAM_R2C = ZR_RST_QAM_R2C[ZR_R2_W-1:0];
  localparam [ZR_R2_W-1:0] RST_QAM_THR_LO = ZR_RST_QAM_THR_LO[ZR_R2_W-1:0];
  localparam [ZR_R2_W-1:0] RST_QAM_THR_HI = ZR_RST_QAM_THR_HI[ZR_R2_W-1:0];
  localparam [ZR_MSEL_W-1:0] RST_MSEL = ZR_RST_MSEL[ZR_MSEL_W-1:0];
  localparam [ZR_STEP_W-1:0] RST_STEP = ZR_RST_STEP[ZR_STEP_W-1:0];
  localparam [ZR_NFILT-1:0] RST_FREEZE = ZR_RST_FREEZE[ZR_NFILT-1:0];
  localparam [ZR_LEAK_W-1:0] RST_LEAK = ZR_RST_LEAK[ZR_LEAK_W-1:0];
  localparam [ZR_TAP_W-1:0] RST_SPIKE = ZR_RST_SPIKE[ZR_TAP_W-1:0];
  localparam [ZR_AMP_SHIFT_W-1:0] RST_AMP_SHIFT = ZR_RST_AMP_SHIFT[ZR_AMP_SHIFT_W-1:0];
  localparam [ZR_AMP_TGT_W-1:0] RST_AMP_QAM = ZR_RST_AMP_QAM[ZR_AMP_TGT_W-1:0];
  localparam [ZR_AMP_TGT_W-1:0] RST_AMP_QPSK = ZR_RST_AMP_QPSK[ZR_AMP_TGT_W-1:0];
  localparam [ZR_RUNG_BEATS_W-1:0] RST_RUNG_BEATS = ZR_RST_RUNG_BEATS[ZR_RUNG_BEATS_W-1:0];
  localparam [ZR_STEP_W-1:0] RST_START_STEP = ZR_RST_START_STEP[ZR_STEP_W-1:0];
  localparam [ZR_FOE_AVG_W-1:0] RST_FOE_AVG = ZR_RST_FOE_AVG[ZR_FOE_AVG_W-1:0];
  localparam [ZR_FOE_ALPHA_W-1:0] RST_FOE_ALPHA = ZR_RST_FOE_ALPHA[ZR_FOE_ALPHA_W-1:0];
  localparam [ZR_SLIP_THR_W-1:0] RST_SLIP_THR = ZR_RST_SLIP_THR[ZR_SLIP_THR_W-1:0];
  localparam [ZR_LLR_SCALE_W-1:0] RST_LLR_SCALE = ZR_RST_LLR_SCALE[ZR_LLR_SCALE_W-1:0];
  localparam [0:0] RST_FMT = ZR_RST_FMT[0:0];
  localparam [0:0] RST_DC_EN = ZR_RST_DC_EN[0:0];
  localparam [0:0] RST_TR_EN = ZR_RST_TR_EN[0:0];
  localparam [0:0] RST_FOE_EN = ZR_RST_FOE_EN[0:0];
  localparam [0:0] RST_CPR_EN = ZR_RST_CPR_EN[0:0];

  input wire clk;
  input wire rst_n;
  input wire [WORD_W-1:0] addr;
  input wire write_en;
  input wire [DATA_W-1:0] write_data;
  input wire [DATA_W-1:0] write_mask;
  output reg bank_hit;
  output reg [DATA_W-1:0] bank_word;
  output wire msel_bad;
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
  output wire csr_llr_auto;

  reg                        fmt_q;
  reg                        dc_en_q;
  reg  [  ZR_DC_SHIFT_W-1:0] dc_shift_q;
  reg                        gs_en_q;
  reg                        gs_frz_q;
  reg  [    ZR_GS_BLK_W-1:0] gs_blk_q;
  reg  [   ZR_GS_STEP_W-1:0] gs_step_q;
  reg  [    ZR_GS_PWR_W-1:0] gs_pwr_q;
  reg  [      ZR_GAIN_W-1:0] gain_xi_q;
  reg  [      ZR_GAIN_W-1:0] gain_xq_q;
  reg  [      ZR_GAIN_W-1:0] gain_yi_q;
  reg  [      ZR_GAIN_W-1:0] gain_yq_q;
  reg  [      ZR_SKEW_W-1:0] skew_x_q;
  reg  [      ZR_SKEW_W-1:0] skew_y_q;
  reg                        tr_en_q;
  reg  [     ZR_TR_KP_W-1:0] tr_kp_q;
  reg  [     ZR_TR_KI_W-1:0] tr_ki_q;
  reg  [   ZR_TR_GEAR_W-1:0] tr_gkp_q;
  reg  [   ZR_TR_GEAR_W-1:0] tr_gki_q;
  reg  [    ZR_TR_DLY_W-1:0] tr_dly_q;
  reg  [    ZR_TR_IVL_W-1:0] tr_ivl_q;
  reg  [ ZR_CMA_BEATS_W-1:0] cma_beats_q;
  reg  [        ZR_R2_W-1:0] cma_r2_q;
  reg  [        ZR_R2_W-1:0] qpsk_r2_q;
  reg  [        ZR_R2_W-1:0] qam_r2a_q;
  reg  [        ZR_R2_W-1:0] qam_r2b_q;
  reg  [        ZR_R2_W-1:0] qam_r2c_q;
  reg  [        ZR_R2_W-1:0] qam_thr_lo_q;
  reg  [        ZR_R2_W-1:0] qam_thr_hi_q;
  reg  [      ZR_MSEL_W-1:0] msel_q;
  reg  [      ZR_STEP_W-1:0] step_q;
  reg  [       ZR_NFILT-1:0] freeze_q;
  reg  [      ZR_LEAK_W-1:0] leak_q;
  reg  [       ZR_TAP_W-1:0] spike_q;
  reg  [ ZR_AMP_SHIFT_W-1:0] amp_shift_q;
  reg  [   ZR_AMP_TGT_W-1:0] amp_qam_q;
  reg  [   ZR_AMP_TGT_W-1:0] amp_qpsk_q;
  reg  [ZR_RUNG_BEATS_W-1:0] rung_beats_q;
  reg  [      ZR_STEP_W-1:0] upd_start_q;
  reg                        foe_en_q;
  reg  [   ZR_FOE_AVG_W-1:0] foe_avg_q;
  reg  [ ZR_FOE_ALPHA_W-1:0] foe_alpha_q;
  reg                        cpr_en_q;
  reg  [  ZR_SLIP_THR_W-1:0] slip_thr_q;
  reg  [ ZR_LLR_SCALE_W-1:0] llr_scale_q;
  reg                        llr_auto_q;


  // Reserved bits of the merged word are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         DATA_W-1:0] write_word;
  /* verilator lint_on UNUSEDSIGNAL */

  // Select read data
  always @* begin
    bank_hit  = 1'b1;
    bank_word = {DATA_W{1'b0}};
    case (addr)
      REG_MODE: begin
        bank_word[0] = fmt_q;
      end
      REG_FE_CTRL: begin
        bank_word[0]                              = dc_en_q;
        bank_word[FE_DC_SHIFT_LSB+:ZR_DC_SHIFT_W] = dc_shift_q;
        bank_word[FE_GS_EN_BIT]                   = gs_en_q;
        bank_word[FE_GS_FRZ_BIT]                  = gs_frz_q;
        bank_word[FE_GS_BLK_LSB+:ZR_GS_BLK_W]     = gs_blk_q;
        bank_word[FE_GS_STEP_LSB+:ZR_GS_STEP_W]   = gs_step_q;
        bank_word[FE_GS_PWR_LSB+:ZR_GS_PWR_W]     = gs_pwr_q;
      end
      REG_FE_GAIN_X: begin
        bank_word[ZR_GAIN_W-1:0]             = gain_xi_q;
        bank_word[FE_GAIN_HI_LSB+:ZR_GAIN_W] = gain_xq_q;
      end
      REG_FE_GAIN_Y: begin
        bank_word[ZR_GAIN_W-1:0]             = gain_yi_q;
        bank_word[FE_GAIN_HI_LSB+:ZR_GAIN_W] = gain_yq_q;
      end
      REG_FE_SKEW: begin
        bank_word[ZR_SKEW_W-1:0]            = skew_x_q;
        bank_word[FE_SKEW_Y_LSB+:ZR_SKEW_W] = skew_y_q;
      end
      REG_TR_CTRL: begin
        bank_word[0]                        = tr_en_q;
        bank_word[TR_KP_LSB+:ZR_TR_KP_W]    = tr_kp_q;
        bank_word[TR_KI_LSB+:ZR_TR_KI_W]    = tr_ki_q;
        bank_word[TR_GKP_LSB+:ZR_TR_GEAR_W] = tr_gkp_q;
        bank_word[TR_GKI_LSB+:ZR_TR_GEAR_W] = tr_gki_q;
      end
      REG_TR_SYN: begin
        bank_word[ZR_TR_DLY_W-1:0]         = tr_dly_q;
        bank_word[TR_IVL_LSB+:ZR_TR_IVL_W] = tr_ivl_q;
      end
      REG_ERR_CMA_BEATS: begin
        bank_word[ZR_CMA_BEATS_W-1:0] = cma_beats_q;
      end
      REG_ERR_CMA_R2: begin
        bank_word[ZR_R2_W-1:0] = cma_r2_q;
      end
      REG_ERR_QPSK_R2: begin
        bank_word[ZR_R2_W-1:0] = qpsk_r2_q;
      end
      REG_ERR_QAM_R2A: begin
        bank_word[ZR_R2_W-1:0] = qam_r2a_q;
      end
      REG_ERR_QAM_R2B: begin
        bank_word[ZR_R2_W-1:0] = qam_r2b_q;
      end
      REG_ERR_QAM_R2C: begin
        bank_word[ZR_R2_W-1:0] = qam_r2c_q;
      end
      REG_ERR_QAM_THR_LO: begin
        bank_word[ZR_R2_W-1:0] = qam_thr_lo_q;
      end
      REG_ERR_QAM_THR_HI: begin
        bank_word[ZR_R2_W-1:0] = qam_thr_hi_q;
      end
      REG_UPD_CTRL: begin
        bank_word[ZR_MSEL_W-1:0]            = msel_q;
        bank_word[UPD_STEP_LSB+:ZR_STEP_W]  = step_q;
        bank_word[UPD_FREEZE_LSB+:ZR_NFILT] = freeze_q;
        bank_word[UPD_LEAK_LSB+:ZR_LEAK_W]  = leak_q;
      end
      REG_UPD_SPIKE: begin
        bank_word[ZR_TAP_W-1:0] = spike_q;
      end
      REG_ERR_AMP: begin
        bank_word[ZR_AMP_SHIFT_W-1:0] = amp_shift_q;
      end
      REG_ERR_AMP_TGT: begin
        bank_word[ZR_AMP_TGT_W-1:0]           = amp_qam_q;
        bank_word[AMP_QPSK_LSB+:ZR_AMP_TGT_W] = amp_qpsk_q;
      end
      REG_ERR_LADDER: begin
        bank_word[ZR_RUNG_BEATS_W-1:0] = rung_beats_q;
      end
      REG_UPD_LADDER: begin
        bank_word[ZR_STEP_W-1:0] = upd_start_q;
      end
      REG_FOE_CTRL: begin
        bank_word[0]                             = foe_en_q;
        bank_word[FOE_AVG_LSB+:ZR_FOE_AVG_W]     = foe_avg_q;
        bank_word[FOE_ALPHA_LSB+:ZR_FOE_ALPHA_W] = foe_alpha_q;
      end
      REG_CPR_CTRL: begin
        bank_word[0]                               = cpr_en_q;
        bank_word[CPR_SLIP_THR_LSB+:ZR_SLIP_THR_W] = slip_thr_q;
      end
      REG_DMAP_CTRL: begin
        bank_word[ZR_LLR_SCALE_W-1:0] = llr_scale_q;
        bank_word[DMAP_LLR_AUTO]      = llr_auto_q;
      end
      default: begin
        bank_hit = 1'b0;
      end
    endcase
  end

  // Merge the strobed bytes into the bank's own word
  assign write_word = (bank_word & ~write_mask) | (write_data & write_mask);

  assign msel_bad   = (addr == REG_UPD_CTRL) && !MSEL_ALLOWED[write_word[ZR_MSEL_W-1:0]];

  // Write the shadow settings
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fmt_q        <= RST_FMT;
      dc_en_q      <= RST_DC_EN;
      dc_shift_q   <= RST_DC_SHIFT;
      tr_en_q      <= RST_TR_EN;
      tr_kp_q      <= RST_TR_KP;
      tr_ki_q      <= RST_TR_KI;
      tr_gkp_q     <= RST_TR_GKP;
      tr_gki_q     <= RST_TR_GKI;
      tr_dly_q     <= RST_TR_DLY;
      tr_ivl_q     <= RST_TR_IVL;
      cma_beats_q  <= RST_CMA_BEATS;
      cma_r2_q     <= RST_CMA_R2;
      qpsk_r2_q    <= RST_QPSK_R2;
      qam_r2a_q    <= RST_QAM_R2A;
      qam_r2b_q    <= RST_QAM_R2B;
      qam_r2c_q    <= RST_QAM_R2C;
      qam_thr_lo_q <= RST_QAM_THR_LO;
      qam_thr_hi_q <= RST_QAM_THR_HI;
      msel_q       <= RST_MSEL;
      step_q       <= RST_STEP;
      freeze_q     <= RST_FREEZE;
      leak_q       <= RST_LEAK;
      spike_q      <= RST_SPIKE;
      amp_shift_q  <= RST_AMP_SHIFT;
      amp_qam_q    <= RST_AMP_QAM;
      amp_qpsk_q   <= RST_AMP_QPSK;
      rung_beats_q <= RST_RUNG_BEATS;
      upd_start_q  <= RST_START_STEP;
      foe_en_q     <= RST_FOE_EN;
      foe_avg_q    <= RST_FOE_AVG;
      foe_alpha_q  <= RST_FOE_ALPHA;
      cpr_en_q     <= RST_CPR_EN;
      slip_thr_q   <= RST_SLIP_THR;
      llr_scale_q  <= RST_LLR_SCALE;
      llr_auto_q   <= ZR_RST_LLR_AUTO[0];
    end else if (write_en) begin
      case (addr)
        REG_MODE: begin
          fmt_q <= write_word[0];
        end
        REG_FE_CTRL: begin
          dc_en_q    <= write_word[0];
          dc_shift_q <= write_word[FE_DC_SHIFT_LSB+:ZR_DC_SHIFT_W];
        end
        REG_TR_CTRL: begin
          tr_en_q  <= write_word[0];
          tr_kp_q  <= write_word[TR_KP_LSB+:ZR_TR_KP_W];
          tr_ki_q  <= write_word[TR_KI_LSB+:ZR_TR_KI_W];
          tr_gkp_q <= write_word[TR_GKP_LSB+:ZR_TR_GEAR_W];
          tr_gki_q <= write_word[TR_GKI_LSB+:ZR_TR_GEAR_W];
        end
        REG_TR_SYN: begin
          tr_dly_q <= write_word[ZR_TR_DLY_W-1:0];
          tr_ivl_q <= write_word[TR_IVL_LSB+:ZR_TR_IVL_W];
        end
        REG_ERR_CMA_BEATS: begin
          cma_beats_q <= write_word[ZR_CMA_BEATS_W-1:0];
        end
        REG_ERR_CMA_R2: begin
          cma_r2_q <= write_word[ZR_R2_W-1:0];
        end
        REG_ERR_QPSK_R2: begin
          qpsk_r2_q <= write_word[ZR_R2_W-1:0];
        end
        REG_ERR_QAM_R2A: begin
          qam_r2a_q <= write_word[ZR_R2_W-1:0];
        end
        REG_ERR_QAM_R2B: begin
          qam_r2b_q <= write_word[ZR_R2_W-1:0];
        end
        REG_ERR_QAM_R2C: begin
          qam_r2c_q <= write_word[ZR_R2_W-1:0];
        end
        REG_ERR_QAM_THR_LO: begin
          qam_thr_lo_q <= write_word[ZR_R2_W-1:0];
        end
        REG_ERR_QAM_THR_HI: begin
          qam_thr_hi_q <= write_word[ZR_R2_W-1:0];
        end
        REG_UPD_CTRL: begin
          msel_q   <= write_word[ZR_MSEL_W-1:0];
          step_q   <= write_word[UPD_STEP_LSB+:ZR_STEP_W];
          freeze_q <= write_word[UPD_FREEZE_LSB+:ZR_NFILT];
          leak_q   <= write_word[UPD_LEAK_LSB+:ZR_LEAK_W];
        end
        REG_UPD_SPIKE: begin
          spike_q <= write_word[ZR_TAP_W-1:0];
        end
        REG_ERR_AMP: begin
          amp_shift_q <= write_word[ZR_AMP_SHIFT_W-1:0];
        end
        REG_ERR_AMP_TGT: begin
          amp_qam_q  <= write_word[ZR_AMP_TGT_W-1:0];
          amp_qpsk_q <= write_word[AMP_QPSK_LSB+:ZR_AMP_TGT_W];
        end
        REG_ERR_LADDER: begin
          rung_beats_q <= write_word[ZR_RUNG_BEATS_W-1:0];
        end
        REG_UPD_LADDER: begin
          upd_start_q <= write_word[ZR_STEP_W-1:0];
        end
        REG_FOE_CTRL: begin
          foe_en_q    <= write_word[0];
          foe_avg_q   <= write_word[FOE_AVG_LSB+:ZR_FOE_AVG_W];
          foe_alpha_q <= write_word[FOE_ALPHA_LSB+:ZR_FOE_ALPHA_W];
        end
        REG_CPR_CTRL: begin
          cpr_en_q   <= write_word[0];
          slip_thr_q <= write_word[CPR_SLIP_THR_LSB+:ZR_SLIP_THR_W];
        end
        REG_DMAP_CTRL: begin
          llr_scale_q <= write_word[ZR_LLR_SCALE_W-1:0];
          llr_auto_q  <= write_word[DMAP_LLR_AUTO];
        end
        default: begin
        end
      endcase
    end
  end


  // Write the front-end corrections
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gs_en_q   <= ZR_RST_GS_EN[0];
      gs_frz_q  <= ZR_RST_GS_FRZ[0];
      gs_blk_q  <= ZR_RST_GS_BLK[ZR_GS_BLK_W-1:0];
      gs_step_q <= ZR_RST_GS_STEP[ZR_GS_STEP_W-1:0];
      gs_pwr_q  <= ZR_RST_GS_PWR[ZR_GS_PWR_W-1:0];
      gain_xi_q <= ZR_RST_GAIN[ZR_GAIN_W-1:0];
      gain_xq_q <= ZR_RST_GAIN[ZR_GAIN_W-1:0];
      gain_yi_q <= ZR_RST_GAIN[ZR_GAIN_W-1:0];
      gain_yq_q <= ZR_RST_GAIN[ZR_GAIN_W-1:0];
      skew_x_q  <= ZR_RST_SKEW[ZR_SKEW_W-1:0];
      skew_y_q  <= ZR_RST_SKEW[ZR_SKEW_W-1:0];
    end else if (write_en) begin
      case (addr)
        REG_FE_CTRL: begin
          gs_en_q   <= write_word[FE_GS_EN_BIT];
          gs_frz_q  <= write_word[FE_GS_FRZ_BIT];
          gs_blk_q  <= write_word[FE_GS_BLK_LSB+:ZR_GS_BLK_W];
          gs_step_q <= write_word[FE_GS_STEP_LSB+:ZR_GS_STEP_W];
          gs_pwr_q  <= write_word[FE_GS_PWR_LSB+:ZR_GS_PWR_W];
        end
        REG_FE_GAIN_X: begin
          gain_xi_q <= write_word[ZR_GAIN_W-1:0];
          gain_xq_q <= write_word[FE_GAIN_HI_LSB+:ZR_GAIN_W];
        end
        REG_FE_GAIN_Y: begin
          gain_yi_q <= write_word[ZR_GAIN_W-1:0];
          gain_yq_q <= write_word[FE_GAIN_HI_LSB+:ZR_GAIN_W];
        end
        REG_FE_SKEW: begin
          skew_x_q <= write_word[ZR_SKEW_W-1:0];
          skew_y_q <= write_word[FE_SKEW_Y_LSB+:ZR_SKEW_W];
        end
        default: begin
        end
      endcase
    end
  end

  // Settings outputs
  assign csr_fmt = fmt_q;
  assign csr_dc_en = dc_en_q;
  assign csr_dc_shift = dc_shift_q;
  assign csr_gs_en = gs_en_q;
  assign csr_gs_frz = gs_frz_q;
  assign csr_gs_blk = gs_blk_q;
  assign csr_gs_step = gs_step_q;
  assign csr_gs_pwr = gs_pwr_q;
  assign csr_gain_xi = gain_xi_q;
  assign csr_gain_xq = gain_xq_q;
  assign csr_gain_yi = gain_yi_q;
  assign csr_gain_yq = gain_yq_q;
  assign csr_skew_x = skew_x_q;
  assign csr_skew_y = skew_y_q;
  assign csr_tr_en = tr_en_q;
  assign csr_tr_kp = tr_kp_q;
  assign csr_tr_ki = tr_ki_q;
  assign csr_tr_gkp = tr_gkp_q;
  assign csr_tr_gki = tr_gki_q;
  assign csr_tr_dly = tr_dly_q;
  assign csr_tr_ivl = tr_ivl_q;
  assign csr_cma_beats = cma_beats_q;
  assign csr_cma_r2 = cma_r2_q;
  assign csr_qpsk_r2 = qpsk_r2_q;
  assign csr_qam_r2a = qam_r2a_q;
  assign csr_qam_r2b = qam_r2b_q;
  assign csr_qam_r2c = qam_r2c_q;
  assign csr_qam_thr_lo = qam_thr_lo_q;
  assign csr_qam_thr_hi = qam_thr_hi_q;
  assign csr_upd_msel = msel_q;
  assign csr_upd_step = step_q;
  assign csr_upd_freeze = freeze_q;
  assign csr_upd_leak = leak_q;
  assign csr_upd_spike = spike_q;
  assign csr_amp_shift = amp_shift_q;
  assign csr_amp_qam = amp_qam_q;
  assign csr_amp_qpsk = amp_qpsk_q;
  assign csr_rung_beats = rung_beats_q;
  assign csr_upd_start = upd_start_q;
  assign csr_foe_en = foe_en_q;
  assign csr_foe_avg = foe_avg_q;
  assign csr_foe_alpha = foe_alpha_q;
  assign csr_cpr_en = cpr_en_q;
  assign csr_slip_thr = slip_thr_q;
  assign csr_llr_scale = llr_scale_q;
  assign csr_llr_auto = llr_auto_q;

endmodule
