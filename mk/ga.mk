# Genetic search of the tap widths and the target 1 measurement

GA_DIR := $(BUILD)/ga
GA_LIBS := $(BUILD)/model/libzr_model.so $(BUILD)/chan/libzr_chan.so
GA_PY := ZR_MODEL_LIB=$(BUILD)/model/libzr_model.so ZR_CHAN_LIB=$(BUILD)/chan/libzr_chan.so python3 -u dv/py
GA_WORKERS ?= 3
GA_ARGS ?=
# BER gap in dB of the reference formats at the reset settings (make measure-ber
# MEASURE_TABLE=ref MEASURE_LANES=52), which sets how much a table may lose at
# each point where they meet target 4
GA_BER_GAPS ?= awgn-10=0.41 awgn-12=0.27 awgn-14=0.22 awgn-16=0.22 awgn-18=0.27
GA_STATE ?= dv/ga/ga_state.json
GA_SMOKE_FAST := lanes=8 awgn_beats=600 awgn_from=300 awgn_group=1 awgn_stride=2 \
  conv_beats=800 conv_from=400 \
  qpsk_warm=1000 qpsk_lead=300 qpsk_after=400 \
  track8_window=128 conv8_beats=800 conv8_early=600 rot8_beats=600 qpsk8_switch=500 qpsk8_after=400
TARGET1_TABLE ?= rtl/include/zr_taps_prod.vh
TARGET1_ARGS ?=

.PHONY: ga ga-short ga-smoke ga-install measure-target1 measure-ga-rank test-ga-smoke

# Write the product table of a result and elaborate the block with it at 52 lanes
define GA_TABLE
	@mkdir -p $(1)/include
	@cp rtl/include/zr_taps.vh $(1)/include/
	@python3 rtl/include/gen_tap_tables.py $(1)/include --product $(1)/ga_best.json
	@slang -q -DZR_CFG_LANES=52 -DZR_CFG_TAPS_PROD -I $(1)/include -f rtl/zr_top.f --top zr_top \
	  && echo "ga: the product table elaborates at 52 lanes"
endef

# Full search, then the product table into the build folder
ga: $(GA_LIBS)
	@mkdir -p $(GA_DIR)
	@set -o pipefail; $(GA_PY)/ga_search.py --workers $(GA_WORKERS) --out $(GA_DIR) \
	  --state $(GA_STATE) --ber-gaps $(GA_BER_GAPS) $(GA_ARGS) 2>&1 | tee $(GA_DIR)/ga.log
	$(call GA_TABLE,$(GA_DIR))

# A few generations, to check the path from search to table
ga-short: $(GA_LIBS)
	@mkdir -p $(GA_DIR)-short
	@set -o pipefail; $(GA_PY)/ga_search.py --workers $(GA_WORKERS) --generations 4 \
	  --fast awgn_beats=8000 awgn_from=6000 conv_beats=8000 conv_from=6000 qpsk_after=4000 \
	  --range-lanes 8 --range-beats 3000 \
	  --out $(GA_DIR)-short $(GA_ARGS) 2>&1 | tee $(GA_DIR)-short/ga.log
	$(call GA_TABLE,$(GA_DIR)-short)

# Install the result of make ga as the product table, with the result beside it
ga-install:
	@cp $(GA_DIR)/ga_best.json rtl/include/zr_taps_prod.json
	@python3 rtl/include/gen_tap_tables.py rtl/include --product rtl/include/zr_taps_prod.json

# Replay checks, then two generations of four tables on short 8-lane records, run
# through and again stopped and resumed
TESTS += ga-smoke
ga-smoke: test-ga-smoke

test-ga-smoke: $(GA_LIBS)
	@$(GA_PY)/ga_search.py --smoke --population 4 --generations 2 --lanes 8 --beats 1000 \
	  --fast $(GA_SMOKE_FAST) --workers $(GA_WORKERS) --out $(GA_DIR)-smoke

# Average output SNR of TARGET1_TABLE against the reference formats at 52 lanes
measure-target1: $(GA_LIBS)
	@$(GA_PY)/ga_target1.py --table $(TARGET1_TABLE) --workers $(GA_WORKERS) $(TARGET1_ARGS)

# Rank agreement of the fast score with the runs of measure-target1, on the records of make ga
measure-ga-rank: $(GA_LIBS)
	@$(GA_PY)/ga_rank.py --records $(GA_DIR)/ga_records.pkl --workers $(GA_WORKERS) \
	  --out $(GA_DIR)-rank $(GA_RANK_ARGS)
