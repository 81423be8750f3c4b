[tasks]
commit
commit_l8
cover

[options]
commit: mode prove
commit: depth 12
commit_l8: mode prove
commit_l8: depth 12
cover: mode cover
cover: depth 70

[engines]
smtbmc yices

[script]
commit: read_slang -DZR_CFG_LANES=4 -I . zr_csr_cnt64.v zr_csr_seq.v zr_csr_bank.v zr_csr_mon.v zr_csr.v zr_csr_fv.sv --top zr_csr_fv
commit_l8: read_slang -DZR_CFG_LANES=8 -I . zr_csr_cnt64.v zr_csr_seq.v zr_csr_bank.v zr_csr_mon.v zr_csr.v zr_csr_fv.sv --top zr_csr_fv
cover: read_slang -DZR_CFG_LANES=4 -I . zr_csr_cnt64.v zr_csr_seq.v zr_csr_bank.v zr_csr_mon.v zr_csr.v zr_csr_fv.sv --top zr_csr_fv
prep -top zr_csr_fv

[files]
../../rtl/include/zr_params.vh
../../rtl/include/zr_cfg.vh
../../rtl/csr/zr_csr_cnt64.v
../../rtl/csr/zr_csr_seq.v
../../rtl/csr/zr_csr_bank.v
../../rtl/csr/zr_csr_mon.v
../../rtl/csr/zr_csr.v
zr_csr_fv.sv
