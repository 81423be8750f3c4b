rtl/err/zr_err_amp.v
rtl/err/zr_err_slot.v
rtl/err/zr_err.v
