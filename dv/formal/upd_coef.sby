[tasks]
edge edge_model
full full_model
edge_cover edge_model
full_cover full_model

[options]
edge: mode prove
edge: depth 6
full: mode prove
full: depth 6
edge_cover: mode cover
edge_cover: depth 8
full_cover: mode cover
full_cover: depth 8

[engines]
smtbmc boolector

[script]
edge_model: read_slang -DZR_CFG_LANES=8 -DZR_FV_COEF=40 -I . zr_upd_rsym.v zr_upd_coef.v zr_upd_coef_fv.sv --top zr_upd_coef_fv
full_model: read_slang -DZR_CFG_LANES=8 -DZR_CFG_TAPS_REF -DZR_FV_COEF=10 -I . zr_upd_rsym.v zr_upd_coef.v zr_upd_coef_fv.sv --top zr_upd_coef_fv
prep -top zr_upd_coef_fv
# The products of the update terms are cut, so the terms are free 26-bit
# values in every cycle. The proof then holds for any product.
cutpoint w:u_coef.term_re w:u_coef.term_im

[files]
../../rtl/include/zr_params.vh
../../rtl/include/zr_cfg.vh
../../rtl/include/zr_taps.vh
../../rtl/include/zr_taps_prod.vh
../../rtl/include/zr_taps_ref.vh
../../rtl/upd/zr_upd_rsym.v
../../rtl/upd/zr_upd_coef.v
zr_upd_coef_fv.sv
