rtl/err/zr_err.v
