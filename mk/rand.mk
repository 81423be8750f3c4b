# Runs from random initial state: every register and memory starts from
# Verilator's random values on a fixed seed, and nothing may depend on them

RAND_TB := $(BUILD)/tb/l8/Vzr_tb_top
RAND_INIT = +verilator+rand+reset+2 +verilator+seed+$(1)

# Top level on two or three seeds, on the 8-lane testbench of mk/tb.mk, which
# is included after this file, so its names are spelled out here
TESTS += rand-top-smoke-s1 rand-top-smoke-s2 rand-top-reset-s1 rand-top-reset-s2
TESTS += rand-top-lock-noise-s1 rand-top-lock-noise-s2 rand-top-lock-preload-s3

test-rand-top-smoke-s%: $(RAND_TB)
	@$(TB_RUN) $(call RAND_INIT,$*) +test=smoke +seed=1 +cycles=3000 +watchdog=20000

test-rand-top-reset-s%: $(RAND_TB)
	@$(TB_RUN) $(call RAND_INIT,$*) +test=reset +seed=2 +cycles=400 +watchdog=20000

test-rand-top-lock-noise-s%: $(RAND_TB) tb-lib-model
	@$(TB_LOCK) $(call RAND_INIT,$*) +test=lock-noise +seed=11 +cycles=3000 +watchdog=20000

test-rand-top-lock-preload-s%: $(RAND_TB) tb-lib-model tb-lib-chan
	@$(TB_LOCK) $(call RAND_INIT,$*) +test=lock-preload +source=chan +chan=conv +cycles=2000 \
	  +watchdog=40000

# Unit tests whose own targets start from zero, on the benches of
# mk/mimo.mk and mk/csr.mk, run on two seeds
TESTS += rand-mimo-l4 rand-win-l4 rand-csr-reset

test-rand-mimo-l4: $(MIMO_BUILD)/mimo-l4-test/tb
	@for seed in 31 32; do echo "rand-mimo-l4: running seed $$seed"; \
	  $< +seed=$$seed $(call RAND_INIT,$$seed) || exit 1; done

test-rand-win-l4: $(MIMO_BUILD)/win-l4/tb
	@for seed in 33 34; do echo "rand-win-l4: running seed $$seed"; \
	  $< +seed=$$seed $(call RAND_INIT,$$seed) || exit 1; done

test-rand-csr-reset: csr-build-8
	@for seed in 35 36; do echo "rand-csr-reset: running seed $$seed"; \
	  $(CSR_L8) +test=reset +seed=17 $(call RAND_INIT,$$seed) || exit 1; done
