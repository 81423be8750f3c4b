# Line and branch coverage of the RTL from the top-level benches

# Instrument the top-level benches of make test. COV=0 builds them plain.
COV ?= 1
COV_DIR := $(BUILD)/cov
COV_VFLAGS = $(if $(filter 1,$(COV)),--coverage-line -DZR_TB_COV)

# Each test run writes its own data file, named after its make target
COV_RUN = $(if $(filter 1,$(COV)),+verilator+coverage+file+$(COV_DIR)/$(patsubst test-%,%,$@).dat)

.PHONY: coverage coverage-report

# Run the tests of make test, then merge and check their coverage
coverage:
	@bash dv/regress.sh $(TESTS); status=$$?; \
	  python3 dv/cov/cov_report.py --build $(BUILD) --gaps >/dev/null || status=1; exit $$status

# Merge and check the data of the last run without running anything
coverage-report:
	@python3 dv/cov/cov_report.py --build $(BUILD)

# The regression runs this row after every other one
TESTS += coverage
.PHONY: test-coverage
test-coverage:
	@python3 dv/cov/cov_report.py --build $(BUILD) && echo "TEST PASS coverage"
