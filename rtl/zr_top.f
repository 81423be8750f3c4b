+incdir+rtl/include
rtl/common/zr_rst_sync.v
-f rtl/csr/zr_csr.f
-f rtl/fe/zr_fe.f
-f rtl/tr/zr_tr.f
-f rtl/win/zr_win.f
-f rtl/mimo/zr_mimo.f
-f rtl/err/zr_err.f
-f rtl/upd/zr_upd.f
-f rtl/foe/zr_foe.f
-f rtl/cpr/zr_cpr.f
-f rtl/dmap/zr_dmap.f
-f rtl/mon/zr_mon.f
rtl/top/zr_top.v
