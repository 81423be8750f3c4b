rtl/foe/zr_sincos_table.v
rtl/foe/zr_sincos.v
rtl/foe/zr_derot.v
rtl/foe/zr_cordic.v
rtl/foe/zr_foe_est_smp.v
rtl/foe/zr_foe_est_pair.v
rtl/foe/zr_foe_est.v
rtl/foe/zr_foe_nco.v
rtl/foe/zr_foe.v
