# Leave the modules named in SYN_BLACKBOXES as plain cells

# Drop the parameters of their instances, which the netlist reader of
# OpenROAD does not accept on a cell that a Liberty model defines
set checkpoint $::env(RESULTS_DIR)/1_1_yosys_blackbox.rtlil
write_rtlil $checkpoint
exec python3 $::env(SYN_ROOT)/syn/strip_params.py $checkpoint {*}$::env(SYN_BLACKBOXES) >@ stdout
design -reset
read_rtlil $checkpoint
hierarchy -check -top $::env(DESIGN_NAME)
