// Zaratite-DSP block parameters
//
// Included inside module bodies. The lane count comes from the macro
// ZR_CFG_LANES (52 in the product, 4 and 8 in everyday tests).

`ifndef ZR_CFG_LANES
`define ZR_CFG_LANES 52
`endif

// Lanes and beats
localparam integer ZR_LANES = `ZR_CFG_LANES;
localparam integer ZR_SMPS = 2 * ZR_LANES;
localparam integer ZR_UPD_LANES = (ZR_LANES < 8) ? ZR_LANES : 8;
localparam integer ZR_NTAPS = 21;
localparam integer ZR_NFILT = 4;
localparam integer ZR_NCOEF = ZR_NFILT * ZR_NTAPS;
localparam integer ZR_WIN_SMPS = ZR_SMPS + ZR_NTAPS - 2;
localparam integer ZR_WIN_LEAD = 10;

// Number formats
localparam integer ZR_ADC_W = 8;
localparam integer ZR_SMP_W = 12;
localparam integer ZR_SMP_FRAC = 9;
localparam integer ZR_TAP_W = 16;
localparam integer ZR_TAP_FRAC = 15;
localparam integer ZR_ERR_W = 13;
localparam integer ZR_ERR_FRAC = 10;
localparam integer ZR_LLR_W = 6;
localparam integer ZR_HARD_W = 4;
localparam integer ZR_IDX_W = 64;
localparam integer ZR_POW_W = 24;
localparam integer ZR_EPOCH_W = 5;
localparam integer ZR_OFF_W = 6;
localparam integer ZR_SOFF_W = 7;
localparam integer ZR_SYN_W = 8;

// Tap bus: coefficient c = 21 * filter + n, filters xx, xy, yx, yy
localparam integer ZR_COEF_W = 2 * ZR_TAP_W;
localparam integer ZR_TAPBUS_W = ZR_NCOEF * ZR_COEF_W;
localparam integer ZR_FILT_XX = 0;
localparam integer ZR_FILT_XY = 1;
localparam integer ZR_FILT_YX = 2;
localparam integer ZR_FILT_YY = 3;

// Beat sideband fields
localparam integer ZR_SB_VLD = 0;
localparam integer ZR_SB_CMT = 1;
localparam integer ZR_SB_OFF_LSB = 2;
localparam integer ZR_SB_SCMT = ZR_SB_OFF_LSB + ZR_OFF_W;
localparam integer ZR_SB_SOFF_LSB = ZR_SB_SCMT + 1;
localparam integer ZR_SB_REACQ = ZR_SB_SOFF_LSB + ZR_SOFF_W;
localparam integer ZR_SB_PRE = ZR_SB_REACQ + 1;
localparam integer ZR_SB_W = ZR_SB_PRE + 1;

// Unit latencies in cycles, input port to output port
localparam integer ZR_LAT_FE = 9;
localparam integer ZR_LAT_TR = 6;
localparam integer ZR_LAT_WIN = 3;
localparam integer ZR_LAT_MIMO = 3;
localparam integer ZR_LAT_FOE = 6;
// zr_cpr waits for the groups of 4 symbols that complete the window of its
// last group, so its latency falls as the lane count grows
localparam integer ZR_CPR_WIN_HALF = 12;
localparam integer ZR_LAT_CPR = (4 * ZR_CPR_WIN_HALF + ZR_LANES - 1) / ZR_LANES + 11;
localparam integer ZR_LAT_DMAP = 3;
localparam integer ZR_LAT_ERR = 5;
localparam integer ZR_LAT_DIST = 2;
localparam integer ZR_LAT_UPD = 5;
localparam integer ZR_LAT_TOTAL = ZR_LAT_FE + ZR_LAT_TR + ZR_LAT_WIN + ZR_LAT_MIMO
    + ZR_LAT_FOE + ZR_LAT_CPR + ZR_LAT_DMAP;

// Sample-domain look-back of the filters ahead of zr_win
localparam integer ZR_SMP_LOOKBACK = 4;

// Commit lead in beats
localparam integer ZR_CMT_LEAD = 3;

// Dual path of sample-domain commits: slots P to P + 31, main switch at
// Q = P + 26, alternate samples in slots 4 to 28 (symbols S to S + 12)
localparam integer ZR_DUAL_SLOTS = 32;
localparam integer ZR_DUAL_SPAN = 26;
localparam integer ZR_DUAL_ALT_FIRST = 4;
localparam integer ZR_DUAL_ALT_LAST = 28;
localparam integer ZR_DUAL_SYMS = 12;
