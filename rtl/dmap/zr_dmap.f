rtl/dmap/zr_dmap.v
