rtl/upd/zr_upd_win.v
rtl/upd/zr_upd.v
rtl/upd/zr_upd_slice.v
rtl/upd/zr_upd_coef.v
rtl/upd/zr_upd_rsym.v
rtl/upd/zr_upd_host.v
rtl/upd/zr_upd_reinit.v
rtl/upd/zr_upd_reinit_tap.v
rtl/upd/zr_upd_reinit_sat.v
rtl/common/zr_recip.v
