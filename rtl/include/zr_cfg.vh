// Settings: field widths and reset values
//
// Each unit keeps an active copy of its own fields and resets it to the
// values below, which are also the shadow registers' reset values.

// Modulation format, shared by err, cpr and dmap
localparam integer ZR_FMT_QPSK = 0;
localparam integer ZR_FMT_16QAM = 1;
localparam integer ZR_RST_FMT = ZR_FMT_16QAM;

// zr_fe
localparam integer ZR_DC_SHIFT_W = 4;
localparam integer ZR_RST_DC_EN = 1;
localparam integer ZR_RST_DC_SHIFT = 10;

// zr_fe corrections: gains unsigned Q2.14, skew in 1/64 sample
localparam integer ZR_GAIN_W = 16;
localparam integer ZR_GAIN_FRAC = 14;
localparam integer ZR_SKEW_W = 7;
localparam integer ZR_SKEW_FRAC = 6;
localparam integer ZR_GS_BLK_W = 4;
localparam integer ZR_GS_STEP_W = 4;
localparam integer ZR_GS_PWR_W = 12;
localparam integer ZR_FE_SAT_W = 9;
localparam integer ZR_RST_GAIN = 16384;
localparam integer ZR_RST_SKEW = 0;
localparam integer ZR_RST_GS_EN = 0;
localparam integer ZR_RST_GS_FRZ = 0;
localparam integer ZR_RST_GS_BLK = 4;
localparam integer ZR_RST_GS_STEP = 14;
localparam integer ZR_RST_GS_PWR = 400;

// zr_tr
localparam integer ZR_TR_KP_W = 5;
localparam integer ZR_TR_KI_W = 5;
localparam integer ZR_TR_DLY_W = 8;
localparam integer ZR_TR_IVL_W = 8;
localparam integer ZR_TR_GEAR_W = 3;
localparam integer ZR_RST_TR_EN = 1;
localparam integer ZR_RST_TR_KP = 7;
localparam integer ZR_RST_TR_KI = 14;
localparam integer ZR_RST_TR_DLY = 8;
localparam integer ZR_RST_TR_IVL = 4;
localparam integer ZR_RST_TR_GEAR_KP = 4;
localparam integer ZR_RST_TR_GEAR_KI = 7;

// zr_err: radii squared are unsigned Q2.14
localparam integer ZR_R2_W = 16;
localparam integer ZR_CMA_BEATS_W = 16;
localparam integer ZR_RST_CMA_BEATS = 2048;
localparam integer ZR_RST_CMA_R2 = 13516;
localparam integer ZR_RST_QPSK_R2 = 10240;
localparam integer ZR_RST_QAM_R2A = 2048;
localparam integer ZR_RST_QAM_R2B = 10240;
localparam integer ZR_RST_QAM_R2C = 18432;
localparam integer ZR_RST_QAM_THR_LO = 6144;
localparam integer ZR_RST_QAM_THR_HI = 14336;

// zr_err: amplitude loop and step ladder
localparam integer ZR_AMP_SHIFT_W = 4;
localparam integer ZR_AMP_TGT_W = 16;
localparam integer ZR_RUNG_BEATS_W = 16;
localparam integer ZR_RUNG_W = 4;
localparam integer ZR_RST_AMP_SHIFT = 12;
localparam integer ZR_RST_AMP_QAM = 4352;
localparam integer ZR_RST_AMP_QPSK = 6400;
localparam integer ZR_RST_RUNG_BEATS = 2048;

// zr_upd
localparam integer ZR_MSEL_W = 2;
localparam integer ZR_STEP_W = 4;
localparam integer ZR_LEAK_W = 4;
localparam integer ZR_RST_MSEL = (ZR_UPD_LANES >= 8) ? 3 : (ZR_UPD_LANES >= 4) ? 2 : 1;
localparam integer ZR_RST_STEP = 8;
localparam integer ZR_RST_FREEZE = 0;
localparam integer ZR_RST_LEAK = 0;
localparam integer ZR_RST_SPIKE = 24576;
localparam integer ZR_RST_START_STEP = 5;

// zr_foe
localparam integer ZR_FOE_AVG_W = 4;
localparam integer ZR_FOE_ALPHA_W = 4;
localparam integer ZR_FOE_FREQ_W = 16;
localparam integer ZR_RST_FOE_EN = 1;
localparam integer ZR_RST_FOE_AVG = 5;
localparam integer ZR_RST_FOE_ALPHA = 10;

// zr_cpr: phases in units of 1/256 turn
localparam integer ZR_SLIP_THR_W = 8;
localparam integer ZR_RST_CPR_EN = 1;
localparam integer ZR_RST_SLIP_THR = 40;

// zr_dmap: LLR scale is unsigned Q4.4
localparam integer ZR_LLR_SCALE_W = 8;
localparam integer ZR_RST_LLR_SCALE = 32;
localparam integer ZR_RST_LLR_AUTO = 1;

// zr_mon
localparam integer ZR_MON_BLK_W = 4;
localparam integer ZR_MON_CNT_W = 4;
localparam integer ZR_MON_THR_W = 16;
localparam integer ZR_MON_BEATS_W = 16;
localparam integer ZR_MON_RATIO_W = 8;
localparam integer ZR_MON_SNR_W = 16;
localparam integer ZR_MON_POW_W = 32;
localparam integer ZR_RST_MON_BLK = 8;
localparam integer ZR_RST_MON_LOS_EN = 1;
localparam integer ZR_RST_MON_SING_EN = 1;
localparam integer ZR_RST_MON_LOCK_N = 3;
localparam integer ZR_RST_MON_UNLOCK_N = 3;
localparam integer ZR_RST_MON_LOS_LO = 64;
localparam integer ZR_RST_MON_LOS_HI = 128;
localparam integer ZR_RST_MON_LOS_ON = 256;
localparam integer ZR_RST_MON_LOS_OFF = 256;
localparam integer ZR_RST_MON_EQ_THR = 26;
localparam integer ZR_RST_MON_SLIP_MAX = 0;
localparam integer ZR_RST_MON_TR_THR = 2048;
localparam integer ZR_RST_MON_SING_THR = 230;
localparam integer ZR_RST_MON_SING_HOLD = 4096;
localparam integer ZR_RST_MON_LLR_GAIN = 128;
