# Unit synthesis and static timing on ASAP7

SYN_BUILD := $(BUILD)/syn
SYN_LANES ?= 4
SYN_TIMEOUT ?= 3600
SYN_MEMORY ?= 8192
SYN_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_WC_LIBS = $(sort $(wildcard $(SYN_LIB_DIR)/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*))
SYN_UNITS := csr fe tr win mimo err upd foe cpr dmap mon
SYN_EXTRA := mimo-lane upd-slice cpr-metric cpr-search cpr-unwrap

# Top module and file list of each run
$(foreach unit,$(SYN_UNITS),$(eval SYN_TOP_$(unit) := zr_$(unit)))
$(foreach unit,$(SYN_UNITS),$(eval SYN_LIST_$(unit) := rtl/$(unit)/zr_$(unit).f))
SYN_LIST_cpr := rtl/foe/zr_foe.f rtl/cpr/zr_cpr.f
SYN_TOP_mimo := zr_mimo_dot
SYN_TOP_upd := zr_upd_coef
SYN_TOP_mimo-lane := zr_mimo_lane
SYN_LIST_mimo-lane := rtl/mimo/zr_mimo.f
SYN_TOP_upd-slice := zr_upd_slice
SYN_LIST_upd-slice := rtl/upd/zr_upd.f
SYN_TOP_cpr-metric := zr_cpr_metric
SYN_LIST_cpr-metric := rtl/foe/zr_foe.f rtl/cpr/zr_cpr.f
SYN_TOP_cpr-search := zr_cpr_search
SYN_LIST_cpr-search := rtl/cpr/zr_cpr.f
SYN_TOP_cpr-unwrap := zr_cpr_unwrap
SYN_LIST_cpr-unwrap := rtl/cpr/zr_cpr.f

# Single sources that a unit takes from outside its own list
$(foreach unit,$(SYN_UNITS) $(SYN_EXTRA),$(eval SYN_SRC_$(unit) :=))
SYN_SRC_mon := rtl/common/zr_recip.v

# Modules mapped as their own hierarchy, by name prefix
$(foreach unit,$(SYN_UNITS) $(SYN_EXTRA),$(eval SYN_KEEP_$(unit) :=))
SYN_KEEP_cpr := zr_cpr_metric zr_cpr_search
SYN_KEEP_fe := zr_fe_dc zr_fe_gain zr_fe_skew zr_fe_gs zr_fe_dual_smp zr_fe_dual_tap zr_fe_dual_gs
SYN_KEEP_tr := zr_tr_ted zr_tr_dual_slot

# Limit on a memory that synthesis maps to logic, raised for constant tables
$(foreach unit,$(SYN_UNITS) $(SYN_EXTRA),$(eval SYN_ROM_BITS_$(unit) := 4096))
SYN_ROM_BITS_fe := 8192

# Print the parameters of each run, set for the tiles as their parents set them
$(foreach unit,$(SYN_UNITS) $(SYN_EXTRA),$(eval SYN_PARAMS_$(unit) := true))
SYN_PARAMS_mimo := echo FILT_PAIR 0 IMAG 0
SYN_PARAMS_upd := echo BW 15 D 0 SPIKE 0
SYN_PARAMS_mimo-lane := python3 syn/lane_params.py rtl/include/zr_taps_ref.vh
SYN_PARAMS_upd-slice := echo FILT 0
SYN_PARAMS_cpr-metric := echo MSYMS 1
# The search as zr_cpr sets it at SYN_LANES, and the unwrap of the 52-lane product
SYN_PARAMS_cpr-search := echo GROUPS $(shell echo $$(( $(SYN_LANES) / 4 ))) SCORED 2 \
  AHEAD $(shell echo $$(( (32 + $(SYN_LANES) - 1) / $(SYN_LANES) ))) WIN_HALF 8
SYN_PARAMS_cpr-unwrap := echo GROUPS 13

.PHONY: syn-all syn-check
.PHONY: $(addprefix syn-,$(SYN_UNITS) $(SYN_EXTRA))
.PHONY: $(addprefix sta-,$(SYN_UNITS) $(SYN_EXTRA))

# Check that the flow and the slow-corner libraries are there
syn-check:
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "syn: FLOW_HOME does not point at the OpenROAD flow scripts"; exit 1; fi
	@if [ "$(words $(SYN_WC_LIBS))" -ne 5 ]; then \
	  echo "syn: expected 5 slow-corner RVT libraries, found $(words $(SYN_WC_LIBS))"; exit 1; fi
	@for tool in yosys openroad sta python3; do \
	  command -v $$tool >/dev/null || { echo "syn: missing tool $$tool"; exit 1; }; done

# synthesis and timing of one unit: name
define SYN_UNIT
syn-$(1): syn-check
	@echo "syn-$(1): synthesizing $(SYN_TOP_$(1)) at $(SYN_LANES) lanes"
	@rm -rf $(SYN_BUILD)/$(1) && mkdir -p $(SYN_BUILD)/$(1)
	@params="$$$$($(SYN_PARAMS_$(1)))" || exit 1; \
	  echo "syn-$(1): parameters: $$$${params:-none}"; \
	  echo "syn-$(1): log in $(SYN_BUILD)/$(1)/synth.log"; \
	  export SYN_ROOT=$(CURDIR) SYN_UNIT=$(1) SYN_TOP=$(SYN_TOP_$(1)) SYN_LANES=$(SYN_LANES); \
	  export SYN_PARAMS="$$$$params" SYN_KEEP="$(SYN_KEEP_$(1))" TMPDIR=/tmp; \
	  export SYN_ROM_BITS=$(or $(SYN_ROM_BITS_$(1)),4096); \
	  export SYN_FILES="$$$$(sed -e '/^\s*$$$$/d' -e 's|^|$(CURDIR)/|' $(SYN_LIST_$(1)) | tr '\n' ' ') \
	    $(addprefix $(CURDIR)/,$(SYN_SRC_$(1)))"; \
	  start=$$$$(date +%s); \
	  if ! python3 syn/watch.py --limit-s $(SYN_TIMEOUT) --limit-mb $(SYN_MEMORY) \
	      --log $(SYN_BUILD)/$(1)/synth.log --samples $(SYN_BUILD)/$(1)/memory.txt -- \
	      $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	      DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(SYN_BUILD)/$(1)) synth \
	      > $(SYN_BUILD)/$(1)/watch.log; then \
	    tail -30 $(SYN_BUILD)/$(1)/synth.log; cat $(SYN_BUILD)/$(1)/watch.log; \
	    echo "syn-$(1): synthesis failed or stopped after $$$$(( $$$$(date +%s) - start )) s"; \
	    exit 1; \
	  fi; \
	  sed 's/^watch/syn-$(1)/' $(SYN_BUILD)/$(1)/watch.log; \
	  echo "syn-$(1): synthesis took $$$$(( $$$$(date +%s) - start )) s"
	@python3 syn/summary.py cells $(1) $(SYN_BUILD)/$(1)

sta-$(1): syn-$(1)
	@echo "sta-$(1): timing $(SYN_TOP_$(1)) at the slow corner"
	@SYN_TOP=$(SYN_TOP_$(1)) SYN_LIBS="$(SYN_WC_LIBS)" SYN_SDC=$(CURDIR)/syn/constraints.sdc \
	  SYN_NETLIST=$(SYN_BUILD)/$(1)/results/asap7/$(1)/base/1_2_yosys.v \
	  SYN_OUT=$(SYN_BUILD)/$(1) \
	  sta -no_init -no_splash -exit syn/sta.tcl > $(SYN_BUILD)/$(1)/sta.log 2>&1 \
	  || { tail -20 $(SYN_BUILD)/$(1)/sta.log; echo "sta-$(1): timing failed"; exit 1; }
	@grep "^sta:" $(SYN_BUILD)/$(1)/sta.log
	@python3 syn/summary.py timing $(1) $(SYN_BUILD)/$(1)
endef

$(foreach unit,$(SYN_UNITS) $(SYN_EXTRA),$(eval $(call SYN_UNIT,$(unit))))

# Time every unit, carry on past a failure, then tabulate
syn-all:
	@status=0; \
	$(MAKE) --no-print-directory -k $(addprefix sta-,$(SYN_UNITS)) || status=1; \
	python3 syn/summary.py table $(SYN_BUILD) $(SYN_UNITS) || status=1; \
	exit $$status
