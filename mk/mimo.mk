# zr_win and zr_mimo unit tests

MIMO_BUILD := $(BUILD)/mimo
MIMO_VFLAGS = --binary --timing -j $(NPROC) --assert $(VFLAGS_COMMON) -Irtl/include \
    -Wno-fatal --top-module
MIMO_OPT = -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

# Build the window benches unoptimized and in one compiler run, which takes
# 40 % of the processor time of the default build
MIMO_WIN_OPT = $(MIMO_OPT) -MAKEFLAGS VM_PARALLEL_BUILDS=0

.PHONY: lint-mimo

TESTS += win-l4 win-l8
TESTS += mimo-l4-ref mimo-l4-test mimo-l8-ref mimo-l8-test

# Sources of both benches, for the shared builds below
MIMO_DEPS := $(shell find rtl dv/unit/win dv/unit/mimo -name '*.v' -o -name '*.vh' -o -name '*.f' \
  -o -name '*.sv' 2>/dev/null) dv/checkers/zr_win_chk.sv dv/checkers/zr_mimo_chk.sv

# window tests: name lanes seed. The build is shared with the rows of
# mk/rand.mk that run the same bench.
define MIMO_WIN_TEST
$(MIMO_BUILD)/win-$(1)/tb: $(MIMO_DEPS)
	@mkdir -p $$(@D)
	@$$(call ONCE,$$(@D).lock); echo "win-$(1): building"; \
	  $(VERILATOR) $(MIMO_VFLAGS) tb_win -DZR_CFG_LANES=$(2) $(MIMO_WIN_OPT) --Mdir $$(@D) \
	    -o tb.new -f rtl/win/zr_win.f dv/checkers/zr_win_chk.sv dv/unit/win/tb_win.sv \
	    > $$(@D)/build.log 2>&1 && mv -f $$@.new $$@ || { tail -30 $$(@D)/build.log; exit 1; }

test-win-$(1): $(MIMO_BUILD)/win-$(1)/tb
	@echo "win-$(1): running"
	@$(MIMO_BUILD)/win-$(1)/tb +seed=$(3)
endef

# equalizer tests: name lanes defines seed
define MIMO_FIR_TEST
$(MIMO_BUILD)/mimo-$(1)/tb: $(MIMO_DEPS)
	@mkdir -p $$(@D)
	@$$(call ONCE,$$(@D).lock); echo "mimo-$(1): building"; \
	  $(VERILATOR) $(MIMO_VFLAGS) tb_mimo -DZR_CFG_LANES=$(2) $(3) $(MIMO_OPT) \
	    --Mdir $$(@D) -o tb.new -f rtl/mimo/zr_mimo.f \
	    dv/checkers/zr_mimo_chk.sv dv/unit/mimo/tb_mimo.sv \
	    > $$(@D)/build.log 2>&1 && mv -f $$@.new $$@ || { tail -30 $$(@D)/build.log; exit 1; }

test-mimo-$(1): $(MIMO_BUILD)/mimo-$(1)/tb
	@echo "mimo-$(1): running"
	@$(MIMO_BUILD)/mimo-$(1)/tb +seed=$(4)
endef

$(eval $(call MIMO_WIN_TEST,l4,4,11))
$(eval $(call MIMO_WIN_TEST,l8,8,12))
$(eval $(call MIMO_FIR_TEST,l4-ref,4,-DZR_CFG_TAPS_REF,21))
$(eval $(call MIMO_FIR_TEST,l4-test,4,-DZR_CFG_TAPS_TEST,22))
$(eval $(call MIMO_FIR_TEST,l8-ref,8,-DZR_CFG_TAPS_REF,23))
$(eval $(call MIMO_FIR_TEST,l8-test,8,-DZR_CFG_TAPS_TEST,24))

# equalizer with the searched tap table
TESTS += mimo-l8-prod
$(eval $(call MIMO_FIR_TEST,l8-prod,8,-DZR_CFG_TAPS_PROD,25))

# lint both units alone at every lane count and tap table
lint-mimo:
	@for l in 4 8 52; do for t in "" "-DZR_CFG_TAPS_REF" "-DZR_CFG_TAPS_TEST"; do \
	  echo "lint-mimo: $$l lanes $$t"; \
	  $(VERILATOR) --lint-only -Wall -Wno-DECLFILENAME -Wno-UNUSEDPARAM -Irtl/include -DZR_CFG_LANES=$$l $$t \
	    -f rtl/win/zr_win.f --top-module zr_win || exit 1; \
	  $(VERILATOR) --lint-only -Wall -Wno-DECLFILENAME -Wno-UNUSEDPARAM -Irtl/include -DZR_CFG_LANES=$$l $$t \
	    -f rtl/mimo/zr_mimo.f --top-module zr_mimo || exit 1; \
	done; done
