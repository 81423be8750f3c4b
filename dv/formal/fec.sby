[tasks]
prove_l4
cover_l4

[options]
prove_l4: mode prove
prove_l4: depth 96
cover_l4: mode cover
cover_l4: depth 140

[engines]
smtbmc yices

[script]
# The black-boxed modules compute data only. Their outputs become free
# inputs at the cut points, so the proof holds for any data they produce.
read_slang -DZR_CFG_LANES=4 --blackboxed-module zr_cordic --blackboxed-module zr_cpr_metric --blackboxed-module zr_cpr_search --blackboxed-module zr_cpr_unwrap --blackboxed-module zr_derot --blackboxed-module zr_err --blackboxed-module zr_fe_dc --blackboxed-module zr_fe_dual --blackboxed-module zr_fe_gain --blackboxed-module zr_fe_gs --blackboxed-module zr_fe_pow --blackboxed-module zr_fe_skew --blackboxed-module zr_foe_est --blackboxed-module zr_foe_nco --blackboxed-module zr_mimo_lane --blackboxed-module zr_mon --blackboxed-module zr_tr_dual --blackboxed-module zr_tr_farrow --blackboxed-module zr_tr_loop --blackboxed-module zr_tr_ted --blackboxed-module zr_upd --blackboxed-module zr_sincos -f rtl/zr_top.f zr_fec_fv.sv --top zr_fec_fv
hierarchy -top zr_fec_fv
cutpoint -blackbox
prep -top zr_fec_fv

[files]
rtl ../../rtl
zr_fec_fv.sv
