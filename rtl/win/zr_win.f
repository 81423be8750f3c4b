rtl/win/zr_win_pick.v
rtl/win/zr_win_lane.v
rtl/win/zr_win_comp.v
rtl/win/zr_win.v
