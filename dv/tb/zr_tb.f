+incdir+dv/tb
-f rtl/zr_top.f
dv/tb/zr_apb_if.sv
dv/tb/zr_tb_pkg.sv
dv/checkers/zr_top_chk.sv
dv/tb/zr_tb_top.sv
