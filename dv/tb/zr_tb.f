+incdir+dv/tb
-f rtl/zr_top.f
dv/tb/zr_apb_if.sv
dv/tb/zr_tb_pkg.sv
dv/checkers/zr_top_chk.sv
dv/checkers/zr_fe_chk.sv
dv/checkers/zr_tr_chk.sv
dv/checkers/zr_win_chk.sv
dv/checkers/zr_mimo_chk.sv
dv/checkers/zr_err_chk.sv
dv/checkers/zr_upd_chk.sv
dv/checkers/zr_upd_reinit_chk.sv
dv/checkers/zr_foe_chk.sv
dv/checkers/zr_cpr_chk.sv
dv/checkers/zr_dmap_chk.sv
dv/checkers/zr_mon_chk.sv
dv/checkers/zr_recip_chk.sv
dv/tb/zr_tb_top.sv
