# zr_csr unit tests: lint, then test groups of the register testbench at 4, 8 and 52 lanes

CSR_DIR := $(BUILD)/csr
CSR_RTL := $(shell cat rtl/csr/zr_csr.f)
CSR_DEPS := $(CSR_RTL) rtl/csr/zr_csr.f rtl/include/zr_params.vh rtl/include/zr_cfg.vh \
	sw/zr_regs.h dv/checkers/zr_csr_chk.sv dv/unit/csr/tb_zr_csr.sv dv/unit/csr/zr_csr_regs_dpi.c
CSR_VFLAGS = --binary --timing --assert -Wno-fatal -Wno-WIDTH -Wno-TIMESCALEMOD --x-assign unique --x-initial unique \
	-j $(NPROC) --top-module tb_zr_csr +incdir+rtl/include +incdir+$(CSR_DIR) \
	-CFLAGS "-I$(CURDIR)/sw" -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
CSR_LINT = $(VERILATOR) --lint-only -Wall -Wno-DECLFILENAME -Wno-UNUSEDPARAM +incdir+rtl/include

TESTS += csr-regs csr-pslverr csr-commit csr-commit-l4 csr-cancel csr-cancel-l4 csr-reset

# Register header constants as localparams for the testbench
$(CSR_DIR)/zr_regs.svh: sw/zr_regs.h mk/csr.mk
	@mkdir -p $(@D)
	@sed -n -e 's/^#define \(ZR_[A-Z0-9_]*\) 0x\([0-9A-Fa-f]*\)u$$/localparam int unsigned \1 = 32'"'"'h\2;/p' \
	  -e 's/^#define \(ZR_[A-Z0-9_]*\) \([0-9][0-9]*\)$$/localparam int \1 = \2;/p' $< >$@.$$$$ && mv $@.$$$$ $@

# Build under a lock, so that parallel tests of one lane count never run a
# binary that another test is still linking
CSR_BUILD = @mkdir -p $(CSR_DIR)/l$(1) && flock $(CSR_DIR)/l$(1).lock \
	$(MAKE) --no-print-directory $(CSR_DIR)/l$(1)/tb.stamp

.PHONY: csr-build-4 csr-build-8 csr-build-52

csr-build-4: $(CSR_DIR)/zr_regs.svh
	$(call CSR_BUILD,4)

csr-build-8: $(CSR_DIR)/zr_regs.svh
	$(call CSR_BUILD,8)

csr-build-52: $(CSR_DIR)/zr_regs.svh
	$(call CSR_BUILD,52)

# Lint the unit alone, then build the testbench at L lanes
$(CSR_DIR)/l%/tb.stamp: $(CSR_DEPS) $(CSR_DIR)/zr_regs.svh
	@echo "csr: lint at $* lanes"
	@$(CSR_LINT) -DZR_CFG_LANES=$* -f rtl/csr/zr_csr.f --top-module zr_csr >$(@D)/lint.log 2>&1 \
	  || { cat $(@D)/lint.log; echo "TEST FAIL: zr_csr lint at $* lanes"; exit 1; }
	@echo "csr: building the $* lane testbench"
	@$(VERILATOR) $(CSR_VFLAGS) -DZR_CFG_LANES=$* --Mdir $(@D) -o Vtb_zr_csr \
	  -f rtl/csr/zr_csr.f dv/checkers/zr_csr_chk.sv dv/unit/csr/tb_zr_csr.sv \
	  dv/unit/csr/zr_csr_regs_dpi.c >$(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; echo "TEST FAIL: csr testbench build at $* lanes"; exit 1; }
	@touch $@

CSR_L4 := $(CSR_DIR)/l4/Vtb_zr_csr
CSR_L8 := $(CSR_DIR)/l8/Vtb_zr_csr
CSR_L52 := $(CSR_DIR)/l52/Vtb_zr_csr

.PHONY: test-csr-regs test-csr-pslverr test-csr-commit test-csr-commit-l4 test-csr-cancel \
	test-csr-cancel-l4 test-csr-reset

test-csr-regs: csr-build-8
	@$(CSR_L8) +test=regs +seed=11

test-csr-pslverr: csr-build-4
	@$(CSR_L4) +test=pslverr +seed=12

test-csr-commit: csr-build-52
	@$(CSR_L52) +test=commit +seed=13

test-csr-commit-l4: csr-build-4
	@$(CSR_L4) +test=commit +seed=14

test-csr-cancel: csr-build-8
	@$(CSR_L8) +test=cancel +seed=15

test-csr-cancel-l4: csr-build-4
	@$(CSR_L4) +test=cancel +seed=16

test-csr-reset: csr-build-8
	@$(CSR_L8) +test=reset +seed=17
