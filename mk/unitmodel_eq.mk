# Unit tests of zr_win, zr_mimo, zr_err and zr_upd against the reference model

UMEQ_DIR := $(BUILD)/unitmodel_eq
UMEQ_MODEL_SRC := $(filter-out dv/model/zr_channel.c,$(sort $(wildcard dv/model/*.c)))
UMEQ_VFLAGS = --cc --exe --build -j $(NPROC) $(VFLAGS_COMMON) -Wno-fatal -Irtl/include \
  -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

# Each test builds its own copy of the model, so parallel runs share no files.
# Arguments: unit, lanes, tap table (ref or test), seed
define UMEQ_TEST
TESTS += $(1)-model-l$(2)
.PHONY: test-$(1)-model-l$(2)
test-$(1)-model-l$(2): UMEQ_OUT = $(UMEQ_DIR)/$(1)-l$(2)
test-$(1)-model-l$(2):
	@echo "$(1)-model-l$(2): building the model"
	@rm -rf $$(UMEQ_OUT) && mkdir -p $$(UMEQ_OUT)/model
	@python3 -c "$$$$MODEL_GEN_PY" $$(UMEQ_OUT)/model/zr_params_gen.h $(MODEL_VH) > /dev/null
	@for src in $(UMEQ_MODEL_SRC); do \
	  $(CCACHE) gcc -O1 -std=c99 -Wall -Wno-unused-parameter -I dv/model -I $$(UMEQ_OUT)/model \
	    -c $$$$src -o $$(UMEQ_OUT)/model/$$$$(basename $$$$src .c).o || exit 1; \
	done
	@ar rcs $$(UMEQ_OUT)/model/libzr_unit_model.a $$(UMEQ_OUT)/model/*.o
	@echo "$(1)-model-l$(2): building zr_$(1) at $(2) lanes with the $(3) tap table"
	@$(VERILATOR) $(UMEQ_VFLAGS) -DZR_CFG_LANES=$(2) $(if $(filter test,$(3)),-DZR_CFG_TAPS_TEST) \
	  $(if $(filter ref,$(3)),-DZR_CFG_TAPS_REF) \
	  --Mdir $$(UMEQ_OUT)/obj --top-module zr_$(1) -o tb -f rtl/$(1)/zr_$(1).f \
	  $(CURDIR)/dv/unit/model/tb_$(1)_model.cpp $(CURDIR)/$$(UMEQ_OUT)/model/libzr_unit_model.a \
	  -CFLAGS "-std=c++14 -DZR_TB_LANES=$(2) -I$(CURDIR)/dv/unit/model -I$(CURDIR)/dv/model \
	    -I$(CURDIR)/$$(UMEQ_OUT)/model" -LDFLAGS -lm \
	  > $$(UMEQ_OUT)/build.log 2>&1 \
	  || { tail -40 $$(UMEQ_OUT)/build.log; echo "$(1)-model-l$(2): build failed"; exit 1; }
	@echo "$(1)-model-l$(2): running"
	@$$(UMEQ_OUT)/obj/tb +verilator+seed+$(4) +verilator+rand+reset+2 +seed=$(4) \
	  +taps=rtl/include/zr_taps_$(3).vh
endef

$(eval $(call UMEQ_TEST,win,4,ref,401))
$(eval $(call UMEQ_TEST,win,8,ref,801))
$(eval $(call UMEQ_TEST,mimo,4,test,402))
$(eval $(call UMEQ_TEST,mimo,8,ref,802))
$(eval $(call UMEQ_TEST,err,4,ref,403))
$(eval $(call UMEQ_TEST,err,8,ref,803))
$(eval $(call UMEQ_TEST,upd,4,test,404))
$(eval $(call UMEQ_TEST,upd,8,ref,804))
