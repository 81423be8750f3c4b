# Narrow tap saturation at the top level, 8 lanes with the test tap table

TAPS_TB_DIR := $(BUILD)/tb/taps8
TAPS_TB := $(TAPS_TB_DIR)/Vzr_tb_top
TAPS_TB_DEPS := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.cpp dv/tb/*.f dv/checkers/zr_top_chk.sv) \
	$(shell find rtl -name '*.v' -o -name '*.vh' -o -name '*.f' 2>/dev/null)

# Build the bench with the table that has one-bit edge taps
$(TAPS_TB): $(TAPS_TB_DEPS) $(BUILD)/tb/zr_regs.svh
	@mkdir -p $(@D)
	@echo "tb: building the 8 lane testbench with the test tap table"
	@flock $(BUILD)/tb/taps8.lock $(VERILATOR) $(TB_VFLAGS) $(TB_OPT0) -DZR_CFG_LANES=8 -DZR_CFG_TAPS_TEST \
	  --Mdir $(@D) -o Vzr_tb_top -f dv/tb/zr_tb.f dv/tb/zr_tb_dpi.cpp >$(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; echo "TEST FAIL: testbench build failed"; exit 1; }

.PHONY: test-top-taps-sat

TESTS += top-taps-sat
test-top-taps-sat: $(TAPS_TB) tb-lib-model tb-lib-chan
	@cd $(CURDIR) && $(TAPS_TB) +model_lib=$(BUILD)/model/libzr_model.so +chan_lib=$(BUILD)/chan/libzr_chan.so \
	  +lockstep +test=taps-sat +source=chan +chan=conv +cycles=3000 +watchdog=60000

# The same test on the product table, in the default 8-lane bench
TESTS += top-taps-sat-prod
test-top-taps-sat-prod: $(TB8) tb-lib-model tb-lib-chan
	@$(TB_RUN) +lockstep +test=taps-sat +source=chan +chan=conv +cycles=3000 +watchdog=60000
