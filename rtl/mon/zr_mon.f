rtl/mon/zr_mon_tree.v
rtl/mon/zr_mon_block.v
rtl/mon/zr_mon_lock.v
rtl/mon/zr_mon_los.v
rtl/mon/zr_mon_tim.v
rtl/mon/zr_mon_sing_lane.v
rtl/mon/zr_mon_sing.v
rtl/mon/zr_mon_snr_pair.v
rtl/mon/zr_mon_snr.v
rtl/mon/zr_mon.v
