# Unit tests of zr_foe, zr_cpr and zr_dmap

BACK_DIR := $(BUILD)/back
BACK_VFLAGS := --cc --exe --build -j $(NPROC) $(VFLAGS_COMMON) --assert -Wno-SYNCASYNCNET \
  -Irtl/include -CFLAGS "-std=c++14 -I$(CURDIR)/dv/unit/foe -I$(CURDIR)/$(BUILD)/model"
BACK_FOE_RTL := $(shell cat rtl/foe/zr_foe.f)
BACK_CPR_RTL := $(shell cat rtl/cpr/zr_cpr.f)

# The search logic makes a lot of C++, which builds twice as fast unoptimized.
BACK_FAST_BUILD := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# build and run one testbench: unit, top module, lane count, sources
define BACK_TEST
TESTS += $(1)
.PHONY: test-$(1)
test-$(1): $(BUILD)/model/zr_params_gen.h
	@echo "$(1): building $(2) at $(3) lanes"
	@mkdir -p $(BACK_DIR)/$(1)
	@$(VERILATOR) $(BACK_VFLAGS) -DZR_CFG_LANES=$(3) -CFLAGS -DZR_TB_LANES=$(3) \
	  --Mdir $(BACK_DIR)/$(1) --top-module $(2) -o tb $(4) > $(BACK_DIR)/$(1)/build.log 2>&1 \
	  || { tail -40 $(BACK_DIR)/$(1)/build.log; echo "$(1): build failed"; exit 1; }
	@echo "$(1): running"
	@$(BACK_DIR)/$(1)/tb +verilator+seed+7
endef

BACK_FOE_TB := dv/checkers/zr_foe_chk.sv $(CURDIR)/dv/unit/foe/tb_foe.cpp
BACK_CORDIC_TB := $(CURDIR)/dv/unit/foe/tb_cordic.cpp

# Build the zr_foe and CORDIC benches unoptimized as well, because their runs
# take seconds and the build dominates
BACK_FOE_TB += $(BACK_FAST_BUILD)
BACK_CORDIC_TB += $(BACK_FAST_BUILD)

$(eval $(call BACK_TEST,foe-cordic,zr_cordic,8,rtl/foe/zr_cordic.v $(BACK_CORDIC_TB)))
$(eval $(call BACK_TEST,foe-l4,zr_foe,4,$(BACK_FOE_RTL) $(BACK_FOE_TB)))
$(eval $(call BACK_TEST,foe-l8,zr_foe,8,$(BACK_FOE_RTL) $(BACK_FOE_TB)))

BACK_CPR_TB := dv/unit/cpr/zr_cpr.vlt dv/checkers/zr_cpr_chk.sv $(CURDIR)/dv/unit/cpr/tb_cpr.cpp \
  -CFLAGS -I$(CURDIR)/dv/unit/cpr $(BACK_FAST_BUILD)

$(eval $(call BACK_TEST,cpr-l4,zr_cpr,4,$(BACK_FOE_RTL) $(BACK_CPR_RTL) $(BACK_CPR_TB)))
$(eval $(call BACK_TEST,cpr-l8,zr_cpr,8,$(BACK_FOE_RTL) $(BACK_CPR_RTL) $(BACK_CPR_TB)))

# The 52-lane build is the only one whose slip prefix has four levels, kept out of make test
$(eval $(call BACK_TEST,cpr-l52,zr_cpr,52,$(BACK_FOE_RTL) $(BACK_CPR_RTL) $(BACK_CPR_TB)))
TESTS := $(filter-out cpr-l52,$(TESTS))

BACK_DMAP_RTL := $(shell cat rtl/dmap/zr_dmap.f)
BACK_DMAP_TB := dv/checkers/zr_dmap_chk.sv $(CURDIR)/dv/unit/dmap/tb_dmap.cpp
BACK_DMAP_TB += $(BACK_FAST_BUILD) --public-flat-rw

$(eval $(call BACK_TEST,dmap-l4,zr_dmap,4,$(BACK_DMAP_RTL) $(BACK_DMAP_TB)))
$(eval $(call BACK_TEST,dmap-l8,zr_dmap,8,$(BACK_DMAP_RTL) $(BACK_DMAP_TB)))

# the three units in lockstep with the back-end reference model
BACK_CHAIN_TB := dv/unit/dmap/zr_back_chain.v $(CURDIR)/dv/unit/dmap/tb_chain.cpp \
  $(CURDIR)/dv/model/zr_model_back.c -CFLAGS -I$(CURDIR)/dv/model \
  $(BACK_FAST_BUILD)

$(eval $(call BACK_TEST,dmap-chain-l8,zr_back_chain,8,$(BACK_FOE_RTL) $(BACK_CPR_RTL) \
  $(BACK_DMAP_RTL) $(BACK_CHAIN_TB)))

# Carrier recovery on the model: output SNR, quadrant changes and slip count
.PHONY: measure-cpr
measure-cpr: $(BUILD)/model/libzr_model.so $(BUILD)/chan/libzr_chan.so
	@for lanes in $(MEASURE_LANES); do \
	  $(MEASURE_PY)/measure_cpr.py --lanes $$lanes --target $@ $(if $(MEASURE_SET),--set $(MEASURE_SET)) \
	    || exit 1; \
	done

# Acquisition of plus and minus 2 GHz on the back-end model, no pass or fail
.PHONY: back-measure-foe
back-measure-foe: $(BUILD)/backmodel/back_selftest
	@for offset in 2e9 -2e9; do \
	  $(BUILD)/backmodel/back_selftest --measure 52 18 500e3 $$offset 1 5 10 8000; \
	  $(BUILD)/backmodel/back_selftest --measure 8 18 500e3 $$offset 1 5 10 30000; \
	done
