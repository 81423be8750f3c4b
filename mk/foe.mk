# Settled residual of zr_foe on the channel set, at 8 and 52 lanes

# The gear reaches alpha 1,024 blocks after the regear, which comes 2,048
# beats after reset, so a run of 70,000 beats scores the settled loop
# over its second half.
MEASURE_FOE_BEATS ?= 70000

.PHONY: measure-foe
measure-foe: $(BUILD)/model/libzr_model.so $(BUILD)/chan/libzr_chan.so
	@for lanes in $(MEASURE_LANES); do \
	  $(MEASURE_PY)/measure_foe.py --lanes $$lanes --beats $(MEASURE_FOE_BEATS) --table $(MEASURE_TABLE) --target $@ \
	    $(if $(MEASURE_SET),--set $(MEASURE_SET)) || exit 1; \
	done
