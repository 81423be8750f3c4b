# Four-state simulation of the zr_fe Gram-Schmidt stage

FEGSX_DIR := $(BUILD)/fe_gs_x
FEGSX_SRC := rtl/fe/zr_fe_gs.v rtl/fe/zr_fe_gs_smp.v rtl/fe/zr_fe_gs_acc.v rtl/fe/zr_fe_gs_scale.v \
  rtl/fe/zr_fe_gs_square.v \
  dv/unit/fe/tb_zr_fe_gs_x.sv

# Icarus Verilog keeps x where a Verilator bench reads 0, as for an array
# read past its end, so this bench checks that the outputs stay known.
.PHONY: test-fe-gs-x
TESTS += fe-gs-x
test-fe-gs-x:
	@mkdir -p $(FEGSX_DIR)
	@command -v iverilog >/dev/null && command -v vvp >/dev/null \
	  || { echo "fe-gs-x: iverilog or vvp not found"; echo "TEST FAIL: fe-gs-x"; exit 1; }
	@failed=0; for lanes in 4 8 52; do \
	  echo "fe-gs-x: building zr_fe_gs at $$lanes lanes"; \
	  if ! iverilog -g2012 -DZR_CFG_LANES=$$lanes -I rtl/include -s tb_zr_fe_gs_x \
	      -o $(FEGSX_DIR)/l$$lanes.vvp $(FEGSX_SRC) >$(FEGSX_DIR)/l$$lanes.build.log 2>&1; then \
	    tail -20 $(FEGSX_DIR)/l$$lanes.build.log; echo "fe-gs-x: build failed"; \
	    echo "TEST FAIL: fe-gs-x"; exit 1; fi; \
	  echo "fe-gs-x: running at $$lanes lanes"; \
	  vvp -n $(FEGSX_DIR)/l$$lanes.vvp >$(FEGSX_DIR)/l$$lanes.log 2>&1; \
	  sed "s/^/fe-gs-x l$$lanes: /" $(FEGSX_DIR)/l$$lanes.log; \
	  grep -q "^TEST PASS" $(FEGSX_DIR)/l$$lanes.log || failed=1; \
	done; \
	if [ $$failed -ne 0 ]; then echo "TEST FAIL: fe-gs-x"; exit 1; fi; \
	echo "TEST PASS: fe-gs-x at 4, 8 and 52 lanes"
