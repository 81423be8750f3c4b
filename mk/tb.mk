# Top-level testbench: one binary per lane count, many tests on each

TB_DIR := $(BUILD)/tb
TB_MODEL := $(BUILD)/model/libzr_model.so
TB_CHAN := $(BUILD)/chan/libzr_chan.so
TB_DEPS := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.cpp dv/tb/*.f dv/checkers/*.sv) \
	$(shell find rtl -name '*.v' -o -name '*.vh' -o -name '*.f' 2>/dev/null)
TB_VFLAGS = --binary --timing --timescale 1ps/1ps --assert -Wno-fatal --x-assign unique --x-initial unique \
	-j $(TB_JOBS) --top-module zr_tb_top +incdir+$(TB_DIR) -CFLAGS "-I$(CURDIR)/dv/model -I$(CURDIR)/sw" -LDFLAGS -ldl \
	$(COV_VFLAGS)

# Capture the alternate window of the dual path where the top has one
TB_VFLAGS += $(if $(shell grep -ls win_alt_xi rtl/top/zr_top.v),-DZR_TB_WIN_ALT)

# Compile the design at -O1, and the slow files and the initial process of
# the testbench at -O0 (see mk/tb_make.sh)
TB_OPT = OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# Unoptimized C++ for the benches that Verilator builds in one step
TB_OPT0 = -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

# Turn the register header's constants into localparams. Parallel tests can
# make the header at once, so each writes its own file and renames it.
$(TB_DIR)/zr_regs.svh: sw/zr_regs.h mk/tb.mk
	@mkdir -p $(@D)
	@sed -n -e 's/^#define \(ZR_[A-Z0-9_]*\) 0x\([0-9A-Fa-f]*\)u$$/localparam int unsigned \1 = 32'"'"'h\2;/p' \
	  -e 's/^#define \(ZR_[A-Z0-9_]*\) \([0-9][0-9]*\)$$/localparam int \1 = \2;/p' $< >$@.$$$$.tmp \
	  && mv -f $@.$$$$.tmp $@

# Compile at most four files of a bench at once and build one bench at a
# time, because the largest files take about 3 GB each to compile
TB_JOBS := $(shell n=$(NPROC); echo $$((n < 4 ? n : 4)))

# Build a testbench once for every row that runs it: folder, description,
# Verilator options, compiler optimization. It is linked under a temporary
# name and renamed, so that no row can start a binary that is still being
# written.
define TB_BUILD
	@mkdir -p $(@D) $(COV_DIR)
	@$(call ONCE,$(@D).lock); exec 8>$(TB_DIR)/bench.lock && flock 8 && echo "tb: building the $(2)"; \
	  { $(VERILATOR) $(filter-out --binary,$(TB_VFLAGS)) --cc --exe --main $(3) --Mdir $(@D) -o Vzr_tb_top.new \
	      -f dv/tb/zr_tb.f dv/tb/zr_tb_dpi.cpp \
	    && bash mk/tb_make.sh $(@D) $(TB_JOBS) $(4); } >$(@D)/build.log 2>&1 \
	  && mv -f $(@D)/Vzr_tb_top.new $@ \
	  || { tail -40 $(@D)/build.log; echo "TEST FAIL: testbench build failed"; exit 1; }
endef

$(TB_DIR)/l%/Vzr_tb_top: $(TB_DEPS) $(TB_DIR)/zr_regs.svh mk/tb_make.sh
	$(call TB_BUILD,l$*,$* lane testbench,-DZR_CFG_LANES=$*,$(TB_OPT))

# The libraries lock and check themselves
.PHONY: tb-lib-model tb-lib-chan
tb-lib-model: $(MODEL_LIB)
tb-lib-chan: $(CHAN_LIB)

# The model and channel libraries built with the address and undefined
# behaviour sanitizers, for the model-san test. The sanitizer runtimes are
# preloaded, because the bench and Python load the libraries with dlopen.
SAN_DIR := $(BUILD)/model-san
SAN_CFLAGS := -g -fno-omit-frame-pointer -fsanitize=address,undefined -fno-sanitize-recover=all
SAN_ENV = ASAN_OPTIONS=detect_leaks=0:abort_on_error=1 UBSAN_OPTIONS=print_stacktrace=1 \
	LD_PRELOAD="$$(gcc -print-file-name=libasan.so) $$(gcc -print-file-name=libubsan.so)"

$(SAN_DIR)/libzr_model.so: $(MODEL_SRC) $(MODEL_HDR) $(MODEL_DIR)/zr_params_gen.h
	@mkdir -p $(@D)
	@echo "model-san: building $@"
	@gcc $(MODEL_CFLAGS) $(SAN_CFLAGS) -shared -o $@.new $(MODEL_SRC) -lm && mv -f $@.new $@

$(SAN_DIR)/libzr_chan.so: dv/model/zr_channel.c dv/model/zr_channel.h
	@mkdir -p $(@D)
	@echo "model-san: building $@"
	@gcc $(CHAN_CFLAGS) $(SAN_CFLAGS) -shared -o $@.new dv/model/zr_channel.c -lm && mv -f $@.new $@

# Run the model self-test, the noise lockstep test and a lockstep test
# through the channel on the sanitized libraries. Any report ends the run.
TESTS += model-san
.PHONY: test-model-san
test-model-san: $(SAN_DIR)/libzr_model.so $(SAN_DIR)/libzr_chan.so $(TB_DIR)/l8/Vzr_tb_top
	@echo "model-san: model self-test"
	@$(SAN_ENV) python3 dv/model/zr_model.py --selftest --lib $(SAN_DIR)/libzr_model.so --lanes 4 8 \
	  --regs doc/registers.rst --taps rtl/include/zr_taps_test.vh >$(SAN_DIR)/selftest.log 2>&1 \
	  || { tail -30 $(SAN_DIR)/selftest.log; echo "TEST FAIL: model-san self-test"; exit 1; }
	@grep -q '^TEST PASS' $(SAN_DIR)/selftest.log || { tail -30 $(SAN_DIR)/selftest.log; \
	  echo "TEST FAIL: model-san self-test"; exit 1; }
	@echo "model-san: noise lockstep"
	@cd $(CURDIR) && $(SAN_ENV) $(TB8) +model_lib=$(SAN_DIR)/libzr_model.so +lockstep +test=lock-noise \
	  +seed=11 +cycles=3000 +watchdog=20000 +verilator+coverage+file+$(SAN_DIR)/coverage.dat \
	  >$(SAN_DIR)/lock-noise.log 2>&1; grep -q '^TEST PASS' $(SAN_DIR)/lock-noise.log \
	  || { tail -30 $(SAN_DIR)/lock-noise.log; echo "TEST FAIL: model-san noise lockstep"; exit 1; }
	@echo "model-san: lockstep through the channel"
	@cd $(CURDIR) && $(SAN_ENV) $(TB8) +model_lib=$(SAN_DIR)/libzr_model.so +chan_lib=$(SAN_DIR)/libzr_chan.so \
	  +lockstep +test=lock-preload +source=chan +chan=conv +cycles=2000 +watchdog=40000 \
	  +verilator+coverage+file+$(SAN_DIR)/coverage.dat >$(SAN_DIR)/lock-preload.log 2>&1; \
	  grep -q '^TEST PASS' $(SAN_DIR)/lock-preload.log \
	  || { tail -30 $(SAN_DIR)/lock-preload.log; echo "TEST FAIL: model-san channel lockstep"; exit 1; }
	@echo "TEST PASS model-san"

# The same 8-lane bench with every file at -O1, the initial process included
$(TB_DIR)/opt8/Vzr_tb_top: $(TB_DEPS) $(TB_DIR)/zr_regs.svh mk/tb_make.sh
	$(call TB_BUILD,opt8,8 lane testbench at -O1,-DZR_CFG_LANES=8,OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1)

TB8 := $(TB_DIR)/l8/Vzr_tb_top
TB52 := $(TB_DIR)/l52/Vzr_tb_top
TB_RUN = cd $(CURDIR) && $(TB8) +model_lib=$(TB_MODEL) +chan_lib=$(TB_CHAN) $(COV_RUN)
# The 52-lane benches keep their coverage data in their own folder, because
# the coverage report merges every file of the coverage folder
TB_COV52 = $(if $(filter 1,$(COV)),+verilator+coverage+file+$(TB_DIR)/$(1)/coverage.dat)
TB_RUN52 = cd $(CURDIR) && $(TB52) +model_lib=$(TB_MODEL) +chan_lib=$(TB_CHAN) $(call TB_COV52,l52)

.PHONY: tb-build lockstep-52 tb-opt

tb-build: $(TB8)

# Port-level tests
TESTS += top-smoke top-reset top-apb top-commit top-latency

test-top-smoke: $(TB8)
	@$(TB_RUN) +test=smoke +seed=1 +cycles=3000 +watchdog=20000

test-top-reset: $(TB8)
	@$(TB_RUN) +test=reset +seed=2 +cycles=400 +watchdog=20000

test-top-apb: $(TB8)
	@$(TB_RUN) +test=apb +seed=3 +watchdog=200000

test-top-commit: $(TB8)
	@$(TB_RUN) +test=commit +seed=4 +watchdog=200000

test-top-latency: $(TB8)
	@$(TB_RUN) +test=latency +seed=5 +source=zero +watchdog=20000

# Lockstep against the reference model, through the channel where one is named
TB_LOCK = $(TB_RUN) +lockstep
LOCK_LIBS := tb-lib-model tb-lib-chan

TESTS += top-lock-noise top-lock-cold top-lock-format top-lock-preload top-lock-mkf
TESTS += top-lock-reacq top-lock-snap top-lock-foe-p2g top-lock-foe-m2g top-lock-foe-zero
TESTS += top-lock-ppm top-lock-ppm-ivl top-lock-phase top-lock-trgain top-lock-los

test-top-lock-noise: $(TB8) tb-lib-model
	@$(TB_LOCK) +test=lock-noise +seed=11 +cycles=3000 +watchdog=20000

test-top-lock-cold: $(TB8) $(LOCK_LIBS)
	@$(TB_LOCK) +test=lock-cold +source=chan +chan=conv +cycles=8000 +watchdog=40000

test-top-lock-format: $(TB8) $(LOCK_LIBS)
	@$(TB_LOCK) +test=lock-format +source=chan +chan=conv-qpsk +cycles=8000 +watchdog=40000

test-top-lock-preload: $(TB8) $(LOCK_LIBS)
	@$(TB_LOCK) +test=lock-preload +source=chan +chan=conv +cycles=2000 +watchdog=40000

test-top-lock-mkf: $(TB8) $(LOCK_LIBS)
	@$(TB_LOCK) +test=lock-mkf +source=chan +chan=rot-fast +cycles=6000 +watchdog=40000

test-top-lock-reacq: $(TB8) $(LOCK_LIBS)
	@$(TB_LOCK) +test=lock-reacq +source=chan +chan=conv +cycles=4000 +watchdog=40000

test-top-lock-snap: $(TB8) $(LOCK_LIBS)
	@$(TB_LOCK) +test=lock-snap +source=chan +chan=conv +cycles=4000 +watchdog=40000

test-top-lock-foe-p2g: $(TB8) $(LOCK_LIBS)
	@$(TB_LOCK) +test=lock-cold +source=chan +chan=foe-p2g +cycles=6000 +watchdog=40000

test-top-lock-foe-m2g: $(TB8) $(LOCK_LIBS)
	@$(TB_LOCK) +test=lock-cold +source=chan +chan=foe-m2g +cycles=6000 +watchdog=40000

test-top-lock-foe-zero: $(TB8) $(LOCK_LIBS)
	@$(TB_LOCK) +test=lock-cold +source=chan +chan=foe-p2g +chan_over=foffset_hz=0 +cycles=6000 \
	  +watchdog=40000

test-top-lock-ppm: $(TB8) $(LOCK_LIBS)
	@$(TB_LOCK) +test=lock-ppm +source=chan +chan=ppm-p100 +cycles=7000 +watchdog=40000

test-top-lock-ppm-ivl: $(TB8) $(LOCK_LIBS)
	@$(TB_LOCK) +test=lock-ppm +source=chan +chan=ppm-p100 +syn_ivl=64 +cycles=7000 +watchdog=40000

test-top-lock-phase: $(TB8) $(LOCK_LIBS)
	@$(TB_LOCK) +test=lock-phase +seed=21 +source=chan +chan=conv +cycles=6000 +watchdog=40000

test-top-lock-trgain: $(TB8) $(LOCK_LIBS)
	@$(TB_LOCK) +test=lock-trgain +seed=22 +source=chan +chan=conv +cycles=6000 +watchdog=40000

TESTS += top-lock-gear
test-top-lock-gear: $(TB8) $(LOCK_LIBS)
	@$(TB_LOCK) +test=lock-gear +seed=24 +source=chan +chan=ppm-p100 +watchdog=60000

test-top-lock-los: $(TB8) $(LOCK_LIBS)
	@$(TB_LOCK) +test=lock-los +seed=23 +source=chan +chan=conv +cycles=6000 +los_beats=300 \
	  +watchdog=40000

# Keep the log of a run outside the regression and fail it unless the
# testbench passed, because the pipe hides the status of the testbench
TB_VERDICT = 2>&1 | tee $(1); grep -q '^TEST PASS' $(1)

# Bit-exact run on the build with every file at -O1, kept out of CI because
# gcc spends more than 25 minutes of processor time on the initial process
# and more than 18 on one group of the slow files
tb-opt: $(TB_DIR)/opt8/Vzr_tb_top tb-lib-model
	@cd $(CURDIR) && $(TB_DIR)/opt8/Vzr_tb_top +model_lib=$(TB_MODEL) +lockstep +test=lock-noise \
	  +seed=11 +cycles=3000 +watchdog=20000 $(call TB_VERDICT,$(TB_DIR)/opt8/run.log)

# Full-size lockstep, kept out of CI for its build time
lockstep-52: $(TB52) $(LOCK_LIBS)
	@$(TB_RUN52) +lockstep +test=lock-cold +source=chan +chan=conv +cycles=3000 +watchdog=20000 \
	  $(call TB_VERDICT,$(TB_DIR)/l52/run.log)

# Full-size lockstep with the reference tap table, in its own folder and
# kept out of CI like lockstep-52
TB52_REF := $(TB_DIR)/l52-ref/Vzr_tb_top

$(TB52_REF): $(TB_DEPS) $(TB_DIR)/zr_regs.svh mk/tb_make.sh
	$(call TB_BUILD,l52-ref,52 lane testbench with the reference tap table,-DZR_CFG_LANES=52 \
	  -DZR_CFG_TAPS_REF,$(TB_OPT))

.PHONY: lockstep-52-ref
lockstep-52-ref: $(TB52_REF) $(LOCK_LIBS)
	@cd $(CURDIR) && $(TB52_REF) +model_lib=$(TB_MODEL) +chan_lib=$(TB_CHAN) $(call TB_COV52,l52-ref) \
	  +lockstep +test=lock-cold +source=chan +chan=conv +cycles=3000 +watchdog=20000 \
	  $(call TB_VERDICT,$(TB_DIR)/l52-ref/run.log)

# Outcome corner cases: m changes during fast rotation, a commit on a slip symbol
TESTS += top-lock-mrot top-lock-slip

test-top-lock-mrot: $(TB8) $(LOCK_LIBS)
	@$(TB_LOCK) +test=lock-mrot +source=chan +chan=rot-fast +watchdog=60000

# A pass of the model alone finds a slip symbol, and the lockstep run
# commits on it. The linewidth is raised to 4 MHz, because the phase search
# no longer slips on conv itself at 8 lanes.
SLIP_CHAN := +source=chan +chan=conv +chan_over=linewidth_hz=4e6
test-top-lock-slip: $(TB8) $(LOCK_LIBS)
	@$(TB_LOCK) +test=lock-slip $(SLIP_CHAN) +cycles=60000 +watchdog=80000

# A turn of the carrier out and back counts one slip per polarization. The
# phase noise of conv is left out, so that the turn alone makes the steps.
TESTS += top-lock-slip-return
test-top-lock-slip-return: $(TB8) $(LOCK_LIBS)
	@$(TB_LOCK) +test=lock-slip-return +source=chan +chan=conv +chan_over=linewidth_hz=0 +turn=out-back \
	  +cycles=6000 +watchdog=40000

# Arms back to back through a commit and in the first cycle after it completes
TESTS += top-commit-close
test-top-commit-close: $(TB8) $(LOCK_LIBS)
	@$(TB_LOCK) +test=commit-close +seed=27 +source=chan +chan=conv +cycles=1000 +watchdog=20000

# Update slots of every m checked against the zr_upd chapter across m
# commits, and a loss of signal at four cycles around a Y reinit
TESTS += top-upd-slots top-lock-los-reinit

test-top-upd-slots: $(TB8) $(LOCK_LIBS)
	@$(TB_LOCK) +test=upd-slots +seed=25 +source=chan +chan=conv +watchdog=40000

test-top-lock-los-reinit: $(TB8) $(LOCK_LIBS)
	@$(TB_LOCK) +test=lock-los-reinit +seed=26 +source=chan +chan=sing +watchdog=40000
