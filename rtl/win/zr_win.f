rtl/win/zr_win.v
