rtl/dmap/zr_dmap_lane.v
rtl/dmap/zr_dmap.v
