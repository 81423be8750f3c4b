rtl/tr/zr_tr_farrow_pair.v
rtl/tr/zr_tr_farrow_group.v
rtl/tr/zr_tr_farrow.v
rtl/tr/zr_tr_ted_term.v
rtl/tr/zr_tr_ted.v
rtl/tr/zr_tr_coef.v
rtl/tr/zr_tr_loop.v
rtl/tr/zr_tr_dual_slot.v
rtl/tr/zr_tr_dual_lane.v
rtl/tr/zr_tr_dual.v
rtl/tr/zr_tr.v
