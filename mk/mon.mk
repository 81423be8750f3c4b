# Unit tests of zr_mon and the serial reciprocal

MON_DIR := $(BUILD)/mon
MON_RTL := $(shell cat rtl/mon/zr_mon.f) rtl/common/zr_recip.v
MON_VFLAGS := --cc --exe --build -j $(NPROC) $(VFLAGS_COMMON) --assert -Wno-SYNCASYNCNET -Irtl/include \
  -CFLAGS "-std=c++14 -I$(CURDIR)/dv/unit/foe -I$(CURDIR)/$(BUILD)/model" \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# build and run one testbench: name, top module, lane count, sources
define MON_TEST
TESTS += $(1)
.PHONY: test-$(1)
test-$(1): $(BUILD)/model/zr_params_gen.h
	@echo "$(1): building $(2) at $(3) lanes"
	@mkdir -p $(MON_DIR)/$(1)
	@$(VERILATOR) $(MON_VFLAGS) -DZR_CFG_LANES=$(3) -CFLAGS -DZR_TB_LANES=$(3) \
	  --Mdir $(MON_DIR)/$(1) --top-module $(2) -o tb $(4) > $(MON_DIR)/$(1)/build.log 2>&1 \
	  || { tail -40 $(MON_DIR)/$(1)/build.log; echo "$(1): build failed"; exit 1; }
	@echo "$(1): running"
	@$(MON_DIR)/$(1)/tb +verilator+seed+7
endef

MON_CHK := dv/checkers/zr_mon_chk.sv dv/checkers/zr_recip_chk.sv

$(eval $(call MON_TEST,mon-recip,zr_recip,8,rtl/common/zr_recip.v dv/checkers/zr_recip_chk.sv \
  $(CURDIR)/dv/unit/mon/tb_recip.cpp))
$(eval $(call MON_TEST,mon-l4,zr_mon,4,$(MON_RTL) $(MON_CHK) $(CURDIR)/dv/unit/mon/tb_mon.cpp))
$(eval $(call MON_TEST,mon-l8,zr_mon,8,$(MON_RTL) $(MON_CHK) $(CURDIR)/dv/unit/mon/tb_mon.cpp))
