# Zaratite-DSP build and test

SHELL := /bin/bash
NPROC ?= $(shell nproc)
BUILD ?= build
LANES ?= 8
VERILATOR ?= verilator
VFLAGS_COMMON = -Wall -Wno-DECLFILENAME -Wno-UNUSEDPARAM --x-assign unique --x-initial unique
TESTS :=

.PHONY: all lint lint-verilator lint-verible elab test regress clean format

all: lint elab

include $(sort $(wildcard mk/*.mk))

# lint the whole block at every supported lane count
lint: lint-verilator lint-verible

lint-verilator:
	@for l in 4 8 52; do \
	  echo "lint: verilator at $$l lanes"; \
	  $(VERILATOR) --lint-only $(VFLAGS_COMMON) -DZR_CFG_LANES=$$l -f rtl/zr_top.f --top-module zr_top || exit 1; \
	done

lint-verible:
	@echo "lint: verible"
	@verible-verilog-lint --rules_config .verible-lint $$(find rtl -name '*.v')

# elaborate the top at 4, 8 and 52 lanes, with every tap table
elab:
	@for l in 4 8 52; do for t in "" "-DZR_CFG_TAPS_TEST" "-DZR_CFG_TAPS_PROD" "-DZR_CFG_TAPS_REF"; do \
	  echo "elab: slang at $$l lanes $$t"; \
	  slang -q -DZR_CFG_LANES=$$l $$t -f rtl/zr_top.f --top zr_top || exit 1; \
	done; done

format:
	@verible-verilog-format --inplace $$(find rtl dv -name '*.v' -o -name '*.sv')

# every test target writes build/results/NAME.{pass,fail}
test:
	@bash dv/regress.sh $(TESTS)

clean:
	rm -rf $(BUILD)

# lint and elaboration count as tests in the regression
TESTS += lint elab
.PHONY: test-lint test-elab
test-lint:
	@$(MAKE) --no-print-directory lint && echo "TEST PASS lint"

test-elab:
	@$(MAKE) --no-print-directory elab && echo "TEST PASS elab"
