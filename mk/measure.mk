# Accuracy and convergence measurements over the reference model

MEASURE_LANES ?= 8 52
MEASURE_SET ?=
MEASURE_CONV_SETS ?= reset
MEASURE_TABLE ?= prod
# BER gap allowed at the points whose miss of target 4 is listed in the known
# issues, at its listed figure for each lane count (make measure-ber, product
# table)
MEASURE_BER_ALLOW ?= awgn-10=0.44
MEASURE_BER_ALLOW_8 ?= awgn-10=0.55
MEASURE_LIBS := $(BUILD)/model/libzr_model.so $(BUILD)/chan/libzr_chan.so
MEASURE_ENV := ZR_MODEL_LIB=$(BUILD)/model/libzr_model.so ZR_CHAN_LIB=$(BUILD)/chan/libzr_chan.so
MEASURE_PY := $(MEASURE_ENV) python3 -u dv/py

.PHONY: measure-snr measure-ber measure-conv measure-jitter measure-gmi measure-all \
	test-measure-smoke test-measure-target1 test-measure-conv test-measure-ber

measure-all: measure-snr measure-ber measure-conv measure-jitter measure-gmi

measure-snr: $(MEASURE_LIBS)
	@for lanes in $(MEASURE_LANES); do \
	  $(MEASURE_PY)/measure_snr.py --lanes $$lanes --target $@ $(if $(MEASURE_SET),--set $(MEASURE_SET)) || exit 1; \
	done

# Every lane count runs, and the target fails when any of them missed
measure-ber: $(MEASURE_LIBS)
	@status=0; for lanes in $(MEASURE_LANES); do \
	  $(MEASURE_PY)/measure_ber.py --lanes $$lanes --table $(MEASURE_TABLE) --target $@ \
	    --allow $$([ "$$lanes" = 8 ] && echo "$(MEASURE_BER_ALLOW_8)" || echo "$(MEASURE_BER_ALLOW)") \
	    $(if $(MEASURE_SET),--set $(MEASURE_SET)) || status=1; \
	done; exit $$status

# Convergence is judged at 52 lanes, the product's update rate per symbol
measure-conv: $(MEASURE_LIBS)
	@status=0; for set in $(MEASURE_CONV_SETS); do \
	  args=$$([ "$$set" = reset ] || echo "--set $$set"); \
	  $(MEASURE_PY)/measure_conv.py --lanes 52 --table $(MEASURE_TABLE) --target $@ $$args || status=1; \
	done; exit $$status

# Timing jitter against the ideal sampling phase, and the LLR information,
# both on the AWGN points at 52 lanes
measure-jitter: $(MEASURE_LIBS)
	@$(MEASURE_PY)/measure_jitter.py --lanes 52 --table $(MEASURE_TABLE) --target $@ \
	  $(if $(MEASURE_SET),--set $(MEASURE_SET))

measure-gmi: $(MEASURE_LIBS)
	@$(MEASURE_PY)/measure_gmi.py --lanes 52 --table $(MEASURE_TABLE) --target $@ \
	  $(if $(MEASURE_SET),--set $(MEASURE_SET))

# Quick SNR run that only checks a number comes out
TESTS += measure-smoke
test-measure-smoke: $(MEASURE_LIBS)
	@$(MEASURE_PY)/measure_snr.py --lanes 8 --symbols 16000 --channels awgn-18 \
	  --no-test-table --smoke --target $@

# Targets 1, 3 and 4 at 52 lanes on the product table and the fixed channel
# seeds, failing on a miss
TESTS += measure-target1 measure-conv measure-ber
test-measure-target1: $(MEASURE_LIBS)
	@$(MEASURE_PY)/ga_target1.py --table rtl/include/zr_taps_prod.vh --lanes 52 --target $@ --test

test-measure-conv: $(MEASURE_LIBS)
	@$(MEASURE_PY)/measure_conv.py --lanes 52 --table prod --target $@ --test

test-measure-ber: $(MEASURE_LIBS)
	@$(MEASURE_PY)/measure_ber.py --lanes 52 --table prod --allow $(MEASURE_BER_ALLOW) \
	  --target $@ --test
