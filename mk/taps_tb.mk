# Narrow tap saturation at the top level, 8 lanes with the test and the
# product tap tables

TAPS_TB_DEPS := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.cpp dv/tb/*.f dv/checkers/*.sv) \
	$(shell find rtl -name '*.v' -o -name '*.vh' -o -name '*.f' 2>/dev/null)

# Build an 8-lane bench with one tap table: name, define
define TAPS_BENCH
$(BUILD)/tb/$(1)/Vzr_tb_top: $(TAPS_TB_DEPS) $(BUILD)/tb/zr_regs.svh mk/tb_make.sh
	$$(call TB_BUILD,$(1),8 lane testbench with $(2),-DZR_CFG_LANES=8 -D$(2),$$(TB_OPT))
endef

$(eval $(call TAPS_BENCH,taps8,ZR_CFG_TAPS_TEST))

TAPS_RUN = +model_lib=$(BUILD)/model/libzr_model.so +chan_lib=$(BUILD)/chan/libzr_chan.so \
	+lockstep +test=taps-sat +source=chan +chan=conv +cycles=3000 +watchdog=60000 $(COV_RUN)

.PHONY: test-top-taps-sat test-top-taps-sat-prod

# The test table has one-bit edge taps
TESTS += top-taps-sat
test-top-taps-sat: $(BUILD)/tb/taps8/Vzr_tb_top tb-lib-model tb-lib-chan
	@cd $(CURDIR) && $< $(TAPS_RUN)

# The product table is the default, so the bench of the lockstep tests runs it
TESTS += top-taps-sat-prod
test-top-taps-sat-prod: $(BUILD)/tb/l8/Vzr_tb_top tb-lib-model tb-lib-chan
	@cd $(CURDIR) && $< $(TAPS_RUN)
