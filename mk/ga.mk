# Genetic search of the tap widths and the target 1 measurement

GA_DIR := $(BUILD)/ga
GA_LIBS := $(BUILD)/model/libzr_model.so $(BUILD)/chan/libzr_chan.so
GA_PY := ZR_MODEL_LIB=$(BUILD)/model/libzr_model.so ZR_CHAN_LIB=$(BUILD)/chan/libzr_chan.so python3 -u dv/py
GA_WORKERS ?= 3
GA_ARGS ?=
TARGET1_TABLE ?= rtl/include/zr_taps_test.vh

.PHONY: ga ga-short ga-smoke measure-target1 test-ga-smoke

# Full search, then the product table into the build folder
ga: $(GA_LIBS)
	@mkdir -p $(GA_DIR)
	@set -o pipefail; $(GA_PY)/ga_search.py --workers $(GA_WORKERS) --out $(GA_DIR) $(GA_ARGS) 2>&1 | tee $(GA_DIR)/ga.log
	@python3 rtl/include/gen_tap_tables.py $(GA_DIR) --product $(GA_DIR)/ga_best.json
	@slang -q -DZR_CFG_LANES=52 -DZR_CFG_TAPS_PROD -I $(GA_DIR) -f rtl/zr_top.f --top zr_top \
	  && echo "ga: the product table elaborates at 52 lanes"

# A few generations, to check the path from search to table
ga-short: $(GA_LIBS)
	@mkdir -p $(GA_DIR)-short
	@set -o pipefail; $(GA_PY)/ga_search.py --workers $(GA_WORKERS) --generations 4 --beats 3000 \
	  --range-lanes 8 --range-beats 3000 \
	  --out $(GA_DIR)-short $(GA_ARGS) 2>&1 | tee $(GA_DIR)-short/ga.log
	@python3 rtl/include/gen_tap_tables.py $(GA_DIR)-short --product $(GA_DIR)-short/ga_best.json
	@slang -q -DZR_CFG_LANES=52 -DZR_CFG_TAPS_PROD -I $(GA_DIR)-short -f rtl/zr_top.f --top zr_top \
	  && echo "ga: the product table elaborates at 52 lanes"

# Two generations of four tables on short runs, twice with one seed
TESTS += ga-smoke
ga-smoke: test-ga-smoke

test-ga-smoke: $(GA_LIBS)
	@$(GA_PY)/ga_search.py --smoke --population 4 --generations 2 --beats 1200 --workers $(GA_WORKERS)

# Average output SNR of TARGET1_TABLE against the reference formats at 52 lanes
measure-target1: $(GA_LIBS)
	@$(GA_PY)/ga_target1.py --table $(TARGET1_TABLE) --workers $(GA_WORKERS)
