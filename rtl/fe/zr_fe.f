rtl/fe/zr_fe_dc.v
rtl/fe/zr_fe_pow_square.v
rtl/fe/zr_fe_pow.v
rtl/fe/zr_fe_gain.v
rtl/fe/zr_fe_skew_table.v
rtl/fe/zr_fe_skew_filter.v
rtl/fe/zr_fe_skew.v
rtl/fe/zr_fe_gs_scale.v
rtl/fe/zr_fe_gs_smp.v
rtl/fe/zr_fe_gs_square.v
rtl/fe/zr_fe_gs_acc.v
rtl/fe/zr_fe_gs.v
rtl/fe/zr_fe_dual_smp.v
rtl/fe/zr_fe_dual_tap.v
rtl/fe/zr_fe_dual_lane.v
rtl/fe/zr_fe_dual_gs.v
rtl/common/zr_dual_track.v
rtl/fe/zr_fe_dual.v
rtl/fe/zr_fe.v
