# Top-level tests for the coverage gaps
#
# This fragment is read before mk/tb.mk, so the prerequisites name the
# 8-lane bench and the model library directly.

TESTS += top-fe-skew-sweep

# Every row of the skew table on both polarizations, checked against the
# filter of the zr_fe chapter and in lockstep
test-top-fe-skew-sweep: $(BUILD)/tb/l8/Vzr_tb_top tb-lib-model
	@$(TB_LOCK) +test=fe-skew-sweep +seed=36 +source=noise +noise_amp=100 +watchdog=60000
