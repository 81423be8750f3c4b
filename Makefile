# Zaratite-DSP build and test

SHELL := /bin/bash
NPROC ?= $(shell nproc)
BUILD ?= build
LANES ?= 8
VERILATOR ?= verilator
VFLAGS_COMMON = -Wall -Wno-DECLFILENAME -Wno-UNUSEDPARAM --x-assign unique --x-initial unique
TESTS :=

# Shared build of a file target. The recipe line holds the named lock and
# ends at once with success when the target has become newer than every
# prerequisite while it waited, because rows that start together all find
# the target missing and only the first one may build it.
ONCE = exec 9>$(1) && flock 9 && if [ -e $@ ] && [ -z "$$(find $^ -newer $@ -print -quit)" ]; then exit 0; fi

.PHONY: all lint lint-verilator lint-verible lint-l4 lint-l8 lint-l52 elab test regress clean format

all: lint elab

include $(sort $(wildcard mk/*.mk))

# lint the whole block at every supported lane count
lint: lint-verilator lint-verible

lint-verilator: lint-l4 lint-l8 lint-l52

# Lint without the DFG optimizer, whose output took the scheduler of the
# 52-lane lint most of its time. That lint drops from about 470 to 300 s of
# processor time and from 5.1 to 3.5 GB. DFG only removes logic and loops,
# so the warnings of the later passes are found without it as well.
lint-l4 lint-l8 lint-l52: lint-l%:
	@echo "lint: verilator at $* lanes"
	@$(VERILATOR) --lint-only $(VFLAGS_COMMON) -fno-dfg -DZR_CFG_LANES=$* -f rtl/zr_top.f --top-module zr_top

lint-verible:
	@echo "lint: verible"
	@verible-verilog-lint --rules_config .verible-lint $$(find rtl -name '*.v')

format:
	@verible-verilog-format --inplace $$(find rtl dv -name '*.v' -o -name '*.sv')

# every test target writes build/results/NAME.{pass,fail}
test:
	@bash dv/regress.sh $(TESTS)

clean:
	rm -rf $(BUILD)

# lint and elaboration count as tests in the regression, each lane count of
# the Verilator lint on its own row
TESTS += lint-l4 lint-l8 lint-l52 lint-verible elab
.PHONY: test-lint test-lint-l4 test-lint-l8 test-lint-l52 test-lint-verible test-elab
test-lint:
	@$(MAKE) --no-print-directory lint && echo "TEST PASS lint"

test-lint-l4 test-lint-l8 test-lint-l52: test-lint-l%:
	@$(MAKE) --no-print-directory lint-l$* && echo "TEST PASS lint-l$*"

test-lint-verible:
	@$(MAKE) --no-print-directory lint-verible && echo "TEST PASS lint-verible"

test-elab:
	@$(MAKE) --no-print-directory elab && echo "TEST PASS elab"
