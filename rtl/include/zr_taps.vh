// Tap-width table select

`ifdef ZR_CFG_TAPS_TEST
`include "zr_taps_test.vh"
`elsif ZR_CFG_TAPS_REF
`include "zr_taps_ref.vh"
`else
`include "zr_taps_prod.vh"
`endif
