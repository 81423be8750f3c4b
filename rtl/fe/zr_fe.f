rtl/fe/zr_fe_dc.v
rtl/fe/zr_fe_pow.v
rtl/fe/zr_fe.v
