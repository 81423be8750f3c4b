rtl/mimo/zr_mimo_group.v
rtl/mimo/zr_mimo_dot.v
rtl/mimo/zr_mimo_lane.v
rtl/mimo/zr_mimo.v
