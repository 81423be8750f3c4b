# Front end and timing recovery unit tests

# zr_tr_dual uses the slot tracking that zr_fe.f lists
RTL_EXTRA_tr := rtl/common/zr_dual_track.v

FETR_DIR := $(BUILD)/fetr
FETR_VFLAGS := --binary --timing --assert -j $(NPROC) --x-assign unique --x-initial unique \
  --unroll-count 4 -Wno-fatal -Wno-lint -Wno-style +incdir+rtl/include
FETR_RUN := +verilator+rand+reset+2 +verilator+seed+7
FE_SRC := $(shell cat rtl/fe/zr_fe.f) dv/checkers/zr_fe_chk.sv dv/unit/fe/tb_zr_fe.sv
TR_SRC := $(shell cat rtl/tr/zr_tr.f) $(RTL_EXTRA_tr) dv/checkers/zr_tr_chk.sv dv/unit/tr/tb_zr_tr.sv

# Build the zr_fe bench with unoptimized C++ in one compiler run, which
# takes 40 % of the processor time of the default build. The zr_tr bench
# keeps the default, because its run is ten times slower at -O0.
FE_SRC += -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0
FE_SRC += -MAKEFLAGS VM_PARALLEL_BUILDS=0

.PHONY: test-fe-l4 test-fe-l8 test-tr-l4 test-tr-l8

# build a testbench at one lane count: unit, lanes, sources
define FETR_BUILD
	@mkdir -p $(FETR_DIR)/$(1)-l$(2)
	@echo "fetr: building tb_zr_$(1) at $(2) lanes"
	@$(VERILATOR) $(FETR_VFLAGS) -DZR_CFG_LANES=$(2) --Mdir $(FETR_DIR)/$(1)-l$(2) \
	  --top-module tb_zr_$(1) -o tb_zr_$(1) $(3) >$(FETR_DIR)/$(1)-l$(2)/build.log 2>&1 \
	  || { tail -40 $(FETR_DIR)/$(1)-l$(2)/build.log; exit 1; }
	@echo "fetr: running tb_zr_$(1) at $(2) lanes"
	@$(FETR_DIR)/$(1)-l$(2)/tb_zr_$(1) $(FETR_RUN)
endef

TESTS += fe-l4
test-fe-l4:
	$(call FETR_BUILD,fe,4,$(FE_SRC))

TESTS += fe-l8
test-fe-l8:
	$(call FETR_BUILD,fe,8,$(FE_SRC))

# Lane gains at and next to both clamps, with the saturation count
FE_GAIN_SRC := $(filter-out dv/unit/fe/tb_zr_fe.sv,$(FE_SRC)) dv/unit/fe/tb_zr_fe_gain.sv

.PHONY: test-fe-gain-l4
TESTS += fe-gain-l4
test-fe-gain-l4:
	$(call FETR_BUILD,fe_gain,4,$(FE_GAIN_SRC))

TESTS += tr-l4
test-tr-l4:
	$(call FETR_BUILD,tr,4,$(TR_SRC))

TESTS += tr-l8
test-tr-l8:
	$(call FETR_BUILD,tr,8,$(TR_SRC))
