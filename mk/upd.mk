# Unit tests of zr_err and zr_upd

UPD_DIR := $(BUILD)/upd
UPD_VFLAGS := --binary --timing --assert -j $(NPROC) -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -fno-inline --unroll-count 1 -Irtl/include -Idv/unit/upd

# Build the zr_err and zr_upd benches with unoptimized C++ in one compiler
# run, which cuts their build by a third or more while their runs stay short
UPD_OPT0 := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
  -MAKEFLAGS VM_PARALLEL_BUILDS=0

TESTS += err-l4 err-l8 err-l52
TESTS += upd-l4-ref upd-l4-test upd-l8-ref upd-l8-test

# zr_err at L lanes, the reference tap table
test-err-l%:
	@mkdir -p $(UPD_DIR)
	@echo "test-err-l$*: building zr_err at $* lanes"
	@$(VERILATOR) $(UPD_VFLAGS) $(UPD_OPT0) -DZR_CFG_LANES=$* -Mdir $(UPD_DIR)/err-l$* \
	  --top-module tb_zr_err -f rtl/err/zr_err.f \
	  dv/checkers/zr_err_chk.sv dv/unit/err/tb_zr_err.sv \
	  >$(UPD_DIR)/err-l$*.build.log 2>&1 \
	  || { tail -40 $(UPD_DIR)/err-l$*.build.log; echo "test-err-l$*: build failed"; exit 1; }
	@echo "test-err-l$*: running"
	@$(UPD_DIR)/err-l$*/Vtb_zr_err

# Two copies of zr_err at 4 lanes, one with zeros and one with noise on
# every invalid beat and in reset, which must agree on every valid beat
TESTS += err-reset-l4
.PHONY: test-err-reset-l4
test-err-reset-l4:
	@mkdir -p $(UPD_DIR)
	@echo "test-err-reset-l4: building two copies of zr_err at 4 lanes"
	@$(VERILATOR) $(UPD_VFLAGS) $(UPD_OPT0) -DZR_CFG_LANES=4 -Mdir $(UPD_DIR)/err-reset-l4 \
	  --top-module tb_zr_err_reset -f rtl/err/zr_err.f \
	  dv/checkers/zr_err_chk.sv dv/unit/err/tb_zr_err_reset.sv \
	  >$(UPD_DIR)/err-reset-l4.build.log 2>&1 \
	  || { tail -40 $(UPD_DIR)/err-reset-l4.build.log; echo "test-err-reset-l4: build failed"; exit 1; }
	@echo "test-err-reset-l4: running with random initial values"
	@$(UPD_DIR)/err-reset-l4/Vtb_zr_err_reset +verilator+rand+reset+2 +verilator+seed+11

# zr_upd at L lanes with the reference or the test tap table
test-upd-l%-ref:
	@$(MAKE) --no-print-directory upd-run UPD_LANES=$* UPD_TABLE=ref UPD_DEFS=-DZR_CFG_TAPS_REF

test-upd-l%-test:
	@$(MAKE) --no-print-directory upd-run UPD_LANES=$* UPD_TABLE=test UPD_DEFS=-DZR_CFG_TAPS_TEST

# zr_upd with the searched tap table
TESTS += upd-l8-prod
test-upd-l%-prod:
	@$(MAKE) --no-print-directory upd-run UPD_LANES=$* UPD_TABLE=prod UPD_DEFS=-DZR_CFG_TAPS_PROD

.PHONY: upd-run
upd-run:
	@mkdir -p $(UPD_DIR)
	@echo "test-upd-l$(UPD_LANES)-$(UPD_TABLE): building zr_upd at $(UPD_LANES) lanes"
	@$(VERILATOR) $(UPD_VFLAGS) $(UPD_OPT0) -DZR_CFG_LANES=$(UPD_LANES) $(UPD_DEFS) \
	  -Mdir $(UPD_DIR)/upd-l$(UPD_LANES)-$(UPD_TABLE) --top-module tb_zr_upd \
	  -f rtl/upd/zr_upd.f dv/checkers/zr_upd_chk.sv dv/unit/upd/tb_zr_upd.sv \
	  >$(UPD_DIR)/upd-l$(UPD_LANES)-$(UPD_TABLE).build.log 2>&1 \
	  || { tail -40 $(UPD_DIR)/upd-l$(UPD_LANES)-$(UPD_TABLE).build.log; \
	       echo "test-upd-l$(UPD_LANES)-$(UPD_TABLE): build failed"; exit 1; }
	@echo "test-upd-l$(UPD_LANES)-$(UPD_TABLE): running"
	@$(UPD_DIR)/upd-l$(UPD_LANES)-$(UPD_TABLE)/Vtb_zr_upd

# Y reinit of zr_upd at L lanes with the reference or the test tap table
TESTS += upd-reinit-l4-test upd-reinit-l8-test upd-reinit-l8-ref

test-upd-reinit-l%-ref:
	@$(MAKE) --no-print-directory upd-reinit-run UPD_LANES=$* UPD_TABLE=ref UPD_DEFS=-DZR_CFG_TAPS_REF

test-upd-reinit-l%-test:
	@$(MAKE) --no-print-directory upd-reinit-run UPD_LANES=$* UPD_TABLE=test UPD_DEFS=-DZR_CFG_TAPS_TEST

TESTS += upd-reinit-l8-prod
TESTS += upd-reinit-l4-prod
test-upd-reinit-l%-prod:
	@$(MAKE) --no-print-directory upd-reinit-run UPD_LANES=$* UPD_TABLE=prod UPD_DEFS=-DZR_CFG_TAPS_PROD

# Y reinit with random tap tables, seed:largest bw, each written into its own
# copy of the include folder so that it replaces the searched table there.
# Kept out of make test, because its two bench builds add about five minutes
UPD_RAND_TABLES := 1:15 2:9
UPD_RAND_VFLAGS := $(filter-out -Irtl/include,$(UPD_VFLAGS))

.PHONY: test-upd-reinit-l8-rand
test-upd-reinit-l8-rand:
	@for table in $(UPD_RAND_TABLES); do \
	  seed=$${table%%:*}; top=$${table##*:}; dir=$(UPD_DIR)/reinit-rand$$seed; \
	  mkdir -p $$dir/include && cp rtl/include/*.vh $$dir/include/ || exit 1; \
	  echo "test-upd-reinit-l8-rand: random tap table $$seed, bw up to $$top"; \
	  python3 -c 'import json, random, sys; r = random.Random(int(sys.argv[1])); \
	    bw = [r.randint(0, int(sys.argv[2])) for c in range(84)]; \
	    print(json.dumps({"bw": bw, "d": [r.randint(0, min(4, b)) for b in bw], "settings": {"seed": sys.argv[1]}}))' \
	    $$seed $$top >$$dir/taps.json || exit 1; \
	  python3 rtl/include/gen_tap_tables.py $$dir/include --product $$dir/taps.json >/dev/null || exit 1; \
	  $(VERILATOR) $(UPD_RAND_VFLAGS) -I$$dir/include -DZR_CFG_LANES=8 -DZR_CFG_TAPS_PROD \
	    -Mdir $$dir/obj --top-module tb_zr_upd_reinit \
	    -f rtl/upd/zr_upd.f dv/checkers/zr_upd_chk.sv dv/checkers/zr_upd_reinit_chk.sv \
	    dv/unit/upd/tb_zr_upd_reinit.sv >$$dir/build.log 2>&1 \
	    || { tail -40 $$dir/build.log; echo "test-upd-reinit-l8-rand: build failed"; exit 1; }; \
	  $$dir/obj/Vtb_zr_upd_reinit || exit 1; \
	done

.PHONY: upd-reinit-run
upd-reinit-run:
	@mkdir -p $(UPD_DIR)
	@echo "test-upd-reinit-l$(UPD_LANES)-$(UPD_TABLE): building zr_upd at $(UPD_LANES) lanes"
	@$(VERILATOR) $(UPD_VFLAGS) -DZR_CFG_LANES=$(UPD_LANES) $(UPD_DEFS) \
	  -Mdir $(UPD_DIR)/reinit-l$(UPD_LANES)-$(UPD_TABLE) --top-module tb_zr_upd_reinit \
	  -f rtl/upd/zr_upd.f dv/checkers/zr_upd_chk.sv dv/checkers/zr_upd_reinit_chk.sv \
	  dv/unit/upd/tb_zr_upd_reinit.sv \
	  >$(UPD_DIR)/reinit-l$(UPD_LANES)-$(UPD_TABLE).build.log 2>&1 \
	  || { tail -40 $(UPD_DIR)/reinit-l$(UPD_LANES)-$(UPD_TABLE).build.log; \
	       echo "test-upd-reinit-l$(UPD_LANES)-$(UPD_TABLE): build failed"; exit 1; }
	@echo "test-upd-reinit-l$(UPD_LANES)-$(UPD_TABLE): running"
	@$(UPD_DIR)/reinit-l$(UPD_LANES)-$(UPD_TABLE)/Vtb_zr_upd_reinit

# Synthesis and static timing of the Y reinit engine
SYN_TOP_upd-reinit := zr_upd_reinit
SYN_LIST_upd-reinit := rtl/upd/zr_upd.f
SYN_PARAMS_upd-reinit := true
$(eval $(call SYN_UNIT,upd-reinit))
.PHONY: syn-upd-reinit sta-upd-reinit

# Signal amplitude on the AWGN channels over the reference model
MEASURE_AMP_LANES ?= 52

.PHONY: measure-amp
measure-amp: $(MEASURE_LIBS)
	@for lanes in $(MEASURE_AMP_LANES); do \
	  $(MEASURE_PY)/measure_amp.py --lanes $$lanes --table $(MEASURE_TABLE) --target $@ $(if $(MEASURE_SET),--set $(MEASURE_SET)) || exit 1; \
	done

# Check that synthesis keeps the input copies of every tap in a filter slice
.PHONY: syn-upd-keep
syn-upd-keep:
	@rm -rf $(BUILD)/syn/upd-keep && mkdir -p $(BUILD)/syn/upd-keep
	@echo "syn-upd-keep: elaborating zr_upd_slice at $(SYN_LANES) lanes with yosys"
	@yosys -q -l $(BUILD)/syn/upd-keep/yosys.log -p "read_slang -DZR_CFG_LANES=$(SYN_LANES) \
	  -I rtl/include --top zr_upd_slice $$(tr '\n' ' ' < rtl/upd/zr_upd.f); \
	  hierarchy -top zr_upd_slice; proc; flatten; opt -full; \
	  tee -q -o $(BUILD)/syn/upd-keep/regs.txt select -list t:\$$dff" \
	  || { echo "syn-upd-keep: yosys failed"; exit 1; }
	@copies=$$(grep -c 'u_coef\.s1_err_re$$' $(BUILD)/syn/upd-keep/regs.txt); \
	  echo "syn-upd-keep: $$copies copies of the error register after merging, expected 21"; \
	  test "$$copies" -eq 21
