[tasks]
tr
tr_open
fe_l0 fe
fe_l1 fe
fe_l2 fe
fe_l3 fe
fe_open fe

[options]
mode prove
depth 8

[engines]
tr: smtbmc yices
tr_open: smtbmc yices
fe: smtbmc bitwuzla

[script]
# The mutant copy names its modules with the suffix _mutant. Only the tiles
# behind the gated samples are cut, and each cut is described in the wrapper.
tr: read_slang -DZR_CFG_LANES=4 -I product/include --blackboxed-module zr_tr_dual_slot --blackboxed-module zr_tr_dual_slot_mutant product/common/zr_dual_track.v product/tr/zr_tr_dual.v product/tr/zr_tr_dual_lane.v product/tr/zr_tr_dual_slot.v mutant/common/zr_dual_track.v mutant/tr/zr_tr_dual.v mutant/tr/zr_tr_dual_lane.v mutant/tr/zr_tr_dual_slot.v zr_tr_dual_miter_fv.sv --top zr_tr_dual_miter_fv
tr_open: read_slang -DZR_CFG_LANES=4 -DZR_FV_OPEN -I product/include --blackboxed-module zr_tr_dual_slot --blackboxed-module zr_tr_dual_slot_mutant product/common/zr_dual_track.v product/tr/zr_tr_dual.v product/tr/zr_tr_dual_lane.v product/tr/zr_tr_dual_slot.v mutant/common/zr_dual_track.v mutant/tr/zr_tr_dual.v mutant/tr/zr_tr_dual_lane.v mutant/tr/zr_tr_dual_slot.v zr_tr_dual_miter_fv.sv --top zr_tr_dual_miter_fv
fe_l0: read_slang -DZR_CFG_LANES=4 -DZR_FV_LANE=0 -I product/include --blackboxed-module zr_fe_dual_tap --blackboxed-module zr_fe_dual_tap_mutant --blackboxed-module zr_fe_dual_gs --blackboxed-module zr_fe_dual_gs_mutant --blackboxed-module zr_fe_skew_table --blackboxed-module zr_fe_skew_table_mutant product/common/zr_dual_track.v product/fe/zr_fe_dual.v product/fe/zr_fe_dual_lane.v product/fe/zr_fe_dual_smp.v product/fe/zr_fe_dual_tap.v product/fe/zr_fe_dual_gs.v product/fe/zr_fe_skew_table.v mutant/common/zr_dual_track.v mutant/fe/zr_fe_dual.v mutant/fe/zr_fe_dual_lane.v mutant/fe/zr_fe_dual_smp.v mutant/fe/zr_fe_dual_tap.v mutant/fe/zr_fe_dual_gs.v mutant/fe/zr_fe_skew_table.v zr_fe_dual_miter_fv.sv --top zr_fe_dual_miter_fv
fe_open: read_slang -DZR_CFG_LANES=4 -DZR_FV_LANE=0 -DZR_FV_OPEN -I product/include --blackboxed-module zr_fe_dual_tap --blackboxed-module zr_fe_dual_tap_mutant --blackboxed-module zr_fe_dual_gs --blackboxed-module zr_fe_dual_gs_mutant --blackboxed-module zr_fe_skew_table --blackboxed-module zr_fe_skew_table_mutant product/common/zr_dual_track.v product/fe/zr_fe_dual.v product/fe/zr_fe_dual_lane.v product/fe/zr_fe_dual_smp.v product/fe/zr_fe_dual_tap.v product/fe/zr_fe_dual_gs.v product/fe/zr_fe_skew_table.v mutant/common/zr_dual_track.v mutant/fe/zr_fe_dual.v mutant/fe/zr_fe_dual_lane.v mutant/fe/zr_fe_dual_smp.v mutant/fe/zr_fe_dual_tap.v mutant/fe/zr_fe_dual_gs.v mutant/fe/zr_fe_skew_table.v zr_fe_dual_miter_fv.sv --top zr_fe_dual_miter_fv
fe_l1: read_slang -DZR_CFG_LANES=4 -DZR_FV_LANE=1 -I product/include --blackboxed-module zr_fe_dual_tap --blackboxed-module zr_fe_dual_tap_mutant --blackboxed-module zr_fe_dual_gs --blackboxed-module zr_fe_dual_gs_mutant --blackboxed-module zr_fe_skew_table --blackboxed-module zr_fe_skew_table_mutant product/common/zr_dual_track.v product/fe/zr_fe_dual.v product/fe/zr_fe_dual_lane.v product/fe/zr_fe_dual_smp.v product/fe/zr_fe_dual_tap.v product/fe/zr_fe_dual_gs.v product/fe/zr_fe_skew_table.v mutant/common/zr_dual_track.v mutant/fe/zr_fe_dual.v mutant/fe/zr_fe_dual_lane.v mutant/fe/zr_fe_dual_smp.v mutant/fe/zr_fe_dual_tap.v mutant/fe/zr_fe_dual_gs.v mutant/fe/zr_fe_skew_table.v zr_fe_dual_miter_fv.sv --top zr_fe_dual_miter_fv
fe_l2: read_slang -DZR_CFG_LANES=4 -DZR_FV_LANE=2 -I product/include --blackboxed-module zr_fe_dual_tap --blackboxed-module zr_fe_dual_tap_mutant --blackboxed-module zr_fe_dual_gs --blackboxed-module zr_fe_dual_gs_mutant --blackboxed-module zr_fe_skew_table --blackboxed-module zr_fe_skew_table_mutant product/common/zr_dual_track.v product/fe/zr_fe_dual.v product/fe/zr_fe_dual_lane.v product/fe/zr_fe_dual_smp.v product/fe/zr_fe_dual_tap.v product/fe/zr_fe_dual_gs.v product/fe/zr_fe_skew_table.v mutant/common/zr_dual_track.v mutant/fe/zr_fe_dual.v mutant/fe/zr_fe_dual_lane.v mutant/fe/zr_fe_dual_smp.v mutant/fe/zr_fe_dual_tap.v mutant/fe/zr_fe_dual_gs.v mutant/fe/zr_fe_skew_table.v zr_fe_dual_miter_fv.sv --top zr_fe_dual_miter_fv
fe_l3: read_slang -DZR_CFG_LANES=4 -DZR_FV_LANE=3 -I product/include --blackboxed-module zr_fe_dual_tap --blackboxed-module zr_fe_dual_tap_mutant --blackboxed-module zr_fe_dual_gs --blackboxed-module zr_fe_dual_gs_mutant --blackboxed-module zr_fe_skew_table --blackboxed-module zr_fe_skew_table_mutant product/common/zr_dual_track.v product/fe/zr_fe_dual.v product/fe/zr_fe_dual_lane.v product/fe/zr_fe_dual_smp.v product/fe/zr_fe_dual_tap.v product/fe/zr_fe_dual_gs.v product/fe/zr_fe_skew_table.v mutant/common/zr_dual_track.v mutant/fe/zr_fe_dual.v mutant/fe/zr_fe_dual_lane.v mutant/fe/zr_fe_dual_smp.v mutant/fe/zr_fe_dual_tap.v mutant/fe/zr_fe_dual_gs.v mutant/fe/zr_fe_skew_table.v zr_fe_dual_miter_fv.sv --top zr_fe_dual_miter_fv
hierarchy -auto-top
cutpoint -blackbox
fe: cutpoint w:*u_smp.gprod_s3
prep -auto-top
memory_map
opt_clean

[files]
product
mutant
zr_tr_dual_miter_fv.sv
zr_fe_dual_miter_fv.sv
