# Leave the modules named in SYN_BLACKBOXES as plain cells

# Drop the parameters of their instances, which the netlist reader of
# OpenROAD does not accept on a cell that a Liberty model defines, and give
# each set of port widths a cell type of its own
set checkpoint $::env(RESULTS_DIR)/1_1_yosys_blackbox.rtlil
write_rtlil $checkpoint
exec python3 $::env(SYN_ROOT)/syn/bbox_ports.py $checkpoint $::env(RESULTS_DIR)/blackboxes.json \
  {*}$::env(SYN_BLACKBOXES) >@ stdout
design -reset
read_rtlil $checkpoint
hierarchy -check -top $::env(DESIGN_NAME)
