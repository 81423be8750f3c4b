[tasks]
host
upd upd_model
upd_cover upd_model

[options]
host: mode prove
host: depth 3
upd: mode prove
upd: depth 3
upd_cover: mode cover
upd_cover: depth 8

[engines]
smtbmc yices

[script]
host: read_slang -DZR_CFG_LANES=4 -DZR_CFG_TAPS_TEST -I . zr_upd_host.v zr_upd_rsym.v zr_upd_snap_prop.sv zr_upd_host_fv.sv --top zr_upd_host_fv
host: prep -top zr_upd_host_fv
upd_model: read_slang -DZR_CFG_LANES=4 -DZR_CFG_TAPS_TEST -I . zr_upd_win.v zr_upd.v zr_upd_slice.v zr_upd_coef.v zr_upd_host.v zr_upd_rsym.v zr_upd_reinit.v zr_upd_reinit_tap.v zr_upd_reinit_sat.v zr_recip.v zr_upd_snap_prop.sv zr_upd_fv.sv --top zr_upd_fv
upd_model: prep -top zr_upd_fv

[files]
../../rtl/include/zr_params.vh
../../rtl/include/zr_cfg.vh
../../rtl/include/zr_taps.vh
../../rtl/include/zr_taps_test.vh
../../rtl/include/zr_taps_ref.vh
../../rtl/include/zr_slot_fn.vh
../../rtl/include/zr_reinit.vh
../../rtl/upd/zr_upd_win.v
../../rtl/upd/zr_upd.v
../../rtl/upd/zr_upd_slice.v
../../rtl/upd/zr_upd_coef.v
../../rtl/upd/zr_upd_host.v
../../rtl/upd/zr_upd_rsym.v
../../rtl/upd/zr_upd_reinit.v
../../rtl/upd/zr_upd_reinit_tap.v
../../rtl/upd/zr_upd_reinit_sat.v
../../rtl/common/zr_recip.v
zr_upd_snap_prop.sv
zr_upd_host_fv.sv
zr_upd_fv.sv
