# Keep the hierarchy of the modules named in SYN_KEEP

# Map the identical instances of each listed module onto one module. Slang
# elaborates every instance as a module of its own, so ABC would otherwise
# map the same logic once per instance.
set checkpoint $::env(RESULTS_DIR)/1_1_yosys_keep.rtlil
write_rtlil $checkpoint
exec python3 $::env(SYN_ROOT)/syn/dedupe.py $checkpoint {*}$::env(SYN_KEEP) >@ stdout
design -reset
read_rtlil $checkpoint
hierarchy -check -top $::env(DESIGN_NAME)

# Mark every instance of a listed module
foreach name $::env(SYN_KEEP) {
  setattr -mod -set keep_hierarchy 1 "${name}\$*"
}
