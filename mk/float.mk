# Double-precision model of the chain beside the bit-accurate model

FLOAT_LANES ?= 52
FLOAT_SET ?=
FLOAT_LIBS := $(BUILD)/model/libzr_model.so $(BUILD)/chan/libzr_chan.so
FLOAT_PY := ZR_MODEL_LIB=$(BUILD)/model/libzr_model.so ZR_CHAN_LIB=$(BUILD)/chan/libzr_chan.so \
	MEASURE_JOBS=$(NPROC) python3 -u dv/py/measure_float.py

.PHONY: measure-float measure-float-cases test-float-smoke measure-bound

# Five AWGN points, both models, equalizer and output SNR, amplitude and BER
measure-float: $(FLOAT_LIBS)
	@$(FLOAT_PY) --lanes $(FLOAT_LANES) --target $@ $(if $(FLOAT_SET),--set $(FLOAT_SET))

# The double-precision model alone at 18 dB, 12,000 beats at 52 lanes
TESTS += float-smoke
test-float-smoke: $(FLOAT_LIBS)
	@$(FLOAT_PY) --lanes 52 --symbols 624000 --channels awgn-18 --float-only --smoke \
	  --target $@

# Commit sequences of failing top-level tests, replayed on both models at 8 lanes
measure-float-cases: $(FLOAT_LIBS)
	@for c in cold preload los-long mrot rot; do $(FLOAT_PY) --lanes 8 --case $$c --target $@ || exit 1; done

# MMSE bound, RDE with the sent ring, RDE, and the bit-accurate model on the AWGN points
BOUND_BEATS ?= 24000
BOUND_ARGS ?=
measure-bound: $(FLOAT_LIBS)
	@OPENBLAS_NUM_THREADS=1 OMP_NUM_THREADS=1 ZR_MODEL_LIB=$(BUILD)/model/libzr_model.so \
	  ZR_CHAN_LIB=$(BUILD)/chan/libzr_chan.so MEASURE_JOBS=$(NPROC) \
	  python3 -u dv/py/measure_bound.py --lanes $(FLOAT_LANES) --beats $(BOUND_BEATS) --table $(MEASURE_TABLE) \
	  --target $@ $(BOUND_ARGS)
