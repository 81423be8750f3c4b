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

// zr_tr
localparam integer ZR_TR_KP_W = 5;
localparam integer ZR_TR_KI_W = 5;
localparam integer ZR_TR_DLY_W = 8;
localparam integer ZR_TR_IVL_W = 8;
localparam integer ZR_RST_TR_EN = 1;
localparam integer ZR_RST_TR_KP = 7;
localparam integer ZR_RST_TR_KI = 14;
localparam integer ZR_RST_TR_DLY = 8;
localparam integer ZR_RST_TR_IVL = 4;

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

// zr_upd
localparam integer ZR_MSEL_W = 2;
localparam integer ZR_STEP_W = 4;
localparam integer ZR_LEAK_W = 4;
localparam integer ZR_RST_MSEL = (ZR_UPD_LANES >= 8) ? 3 : (ZR_UPD_LANES >= 4) ? 2 : 1;
localparam integer ZR_RST_STEP = 6;
localparam integer ZR_RST_FREEZE = 0;
localparam integer ZR_RST_LEAK = 0;
localparam integer ZR_RST_SPIKE = 24576;

// zr_foe
localparam integer ZR_FOE_AVG_W = 4;
localparam integer ZR_FOE_ALPHA_W = 4;
localparam integer ZR_FOE_FREQ_W = 16;
localparam integer ZR_RST_FOE_EN = 1;
localparam integer ZR_RST_FOE_AVG = 5;
localparam integer ZR_RST_FOE_ALPHA = 6;

// zr_cpr: phases in units of 1/256 turn
localparam integer ZR_SLIP_THR_W = 8;
localparam integer ZR_RST_CPR_EN = 1;
localparam integer ZR_RST_SLIP_THR = 40;

// zr_dmap: LLR scale is unsigned Q4.4
localparam integer ZR_LLR_SCALE_W = 8;
localparam integer ZR_RST_LLR_SCALE = 32;
