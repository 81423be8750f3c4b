rtl/csr/zr_csr_cnt64.v
rtl/csr/zr_csr_seq.v
rtl/csr/zr_csr_bank.v
rtl/csr/zr_csr_mon.v
rtl/csr/zr_csr.v
