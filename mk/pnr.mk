# Unit layout on ASAP7, outside the regression

PNR_BUILD := $(BUILD)/pnr
PNR_LANES ?= 4
PNR_CORES ?= 2
PNR_TIMEOUT ?= 14400
PNR_MEMORY ?= 12288
PNR_UTILIZATION ?= 40
PNR_DENSITY ?= 0.60

# Keep a run's folder, so that the flow starts after its last finished step.
# Touch no source or constraint file before a resume, or the flow starts over.
PNR_RESUME ?= 0

# Runs: units laid out whole at 4 lanes, then tiles of the larger units
PNR_RUNS := csr win dmap upd-coef cpr-metric fe-smp fe-tap fe-gs tr-slot tr-farrow

# Top module, file list, single extra sources, parameters and memory limit
# of each run, taken from the synthesis run of the same unit or tile
define PNR_FROM_SYN
PNR_TOP_$(1) = $$(SYN_TOP_$(2))
PNR_LIST_$(1) = $$(SYN_LIST_$(2))
PNR_SRC_$(1) = $$(SYN_SRC_$(2))
PNR_PARAMS_$(1) = $$(SYN_PARAMS_$(2))
PNR_ROM_BITS_$(1) = $$(SYN_ROM_BITS_$(2))
endef
$(eval $(call PNR_FROM_SYN,csr,csr))
$(eval $(call PNR_FROM_SYN,win,win))
$(eval $(call PNR_FROM_SYN,dmap,dmap))
$(eval $(call PNR_FROM_SYN,upd-coef,upd))
$(eval $(call PNR_FROM_SYN,cpr-metric,cpr-metric))

# zr_win passes one window element from its input to its output without a
# register at 4 lanes, so it is laid out at 8 lanes, as its chapter requires
PNR_LANES_win := 8

# Slot tiles of the dual paths and the Farrow filter, which take no parameters
PNR_TOP_fe-smp := zr_fe_dual_smp
PNR_TOP_fe-tap := zr_fe_dual_tap
PNR_TOP_fe-gs := zr_fe_dual_gs
PNR_TOP_tr-slot := zr_tr_dual_slot
PNR_TOP_tr-farrow := zr_tr_farrow
$(foreach run,fe-smp fe-tap fe-gs,$(eval PNR_LIST_$(run) := rtl/fe/zr_fe.f))
$(foreach run,tr-slot tr-farrow,$(eval PNR_LIST_$(run) := rtl/tr/zr_tr.f))
$(foreach run,fe-smp fe-tap fe-gs tr-slot tr-farrow,$(eval PNR_PARAMS_$(run) := true))

# Control outputs that must be known after reset, all of them in zr_csr.
# The metric, slot and Farrow tiles have data outputs only.
PNR_RESET_RUNS := csr win dmap upd-coef
PNR_CONTROL_csr := all
PNR_CONTROL_win := win_sb
PNR_CONTROL_dmap := fec_vld fec_idx dmap_sb
PNR_CONTROL_upd-coef := tap_re tap_im sat

# Tiles left as black boxes in a run, none so far
$(foreach run,$(PNR_RUNS),$(eval PNR_BLACKBOX_$(run) :=))

.PHONY: pnr pnr-summary pnr-reset $(addprefix pnr-,$(PNR_RUNS)) $(addprefix pnr-check-,$(PNR_RUNS))
.PHONY: $(addprefix pnr-reset-,$(PNR_RESET_RUNS))

# Lay out every run, carry on past a failure, then tabulate
pnr:
	@status=0; \
	$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_RUNS)) || status=1; \
	python3 syn/pnr/summary.py $(PNR_BUILD) $(PNR_RUNS) || status=1; \
	exit $$status

# Tabulate runs that are already laid out
PNR_SUMMARY_RUNS ?= $(PNR_RUNS)
pnr-summary:
	@python3 syn/pnr/summary.py $(PNR_BUILD) $(PNR_SUMMARY_RUNS)

# Simulate every routed netlist out of reset, carry on past a failure
pnr-reset:
	@$(MAKE) --no-print-directory -k $(addprefix pnr-reset-,$(PNR_RESET_RUNS))

# layout of one run: name
define PNR_RUN
RUN_LANES_$(1) = $$(or $$(PNR_LANES_$(1)),$$(PNR_LANES))
pnr-$(1): syn-check
	@if [ "$(PNR_RESUME)" = 1 ]; then echo "pnr-$(1): resuming after the last finished step"; \
	  else rm -rf $(PNR_BUILD)/$(1); fi; mkdir -p $(PNR_BUILD)/$(1)
	@echo "pnr-$(1): $$(PNR_TOP_$(1)) at $$(RUN_LANES_$(1)) lanes, $$(SYN_TAPS) tap table, commit $$$$(git rev-parse --short HEAD)$$$$(git diff --quiet HEAD -- rtl || echo ' with local RTL changes')" \
	  | tee $(PNR_BUILD)/$(1)/config.txt
	@params="$$$$($$(PNR_PARAMS_$(1)))" || exit 1; \
	  echo "pnr-$(1): parameters: $$$${params:-none}"; \
	  echo "pnr-$(1): flow log in $(PNR_BUILD)/$(1)/flow.log"; \
	  export PNR_ROOT=$(CURDIR) PNR_RUN=$(1) PNR_TOP=$$(PNR_TOP_$(1)) PNR_LANES=$$(RUN_LANES_$(1)); \
	  export PNR_PARAMS="$$$$params" PNR_BLACKBOXES="$(PNR_BLACKBOX_$(1))" TMPDIR=/tmp; \
	  export PNR_DEFINES="$$(strip $$(SYN_TAPS_DEFINE_$$(SYN_TAPS)) $$(SYN_DEFINES))"; \
	  export PNR_ROM_BITS=$$(or $$(PNR_ROM_BITS_$(1)),4096); \
	  export PNR_UTILIZATION=$(PNR_UTILIZATION) PNR_DENSITY=$(PNR_DENSITY); \
	  export PNR_FILES="$$$$(sed -e '/^\s*$$$$/d' -e 's|^|$(CURDIR)/|' $$(PNR_LIST_$(1)) | tr '\n' ' ') \
	    $$(addprefix $(CURDIR)/,$$(PNR_SRC_$(1)))"; \
	  start=$$$$(date +%s); \
	  if ! python3 syn/watch.py --limit-s $(PNR_TIMEOUT) --limit-mb $(PNR_MEMORY) --period-s 60 \
	      --log $(PNR_BUILD)/$(1)/flow.log --samples $(PNR_BUILD)/$(1)/memory.txt -- \
	      $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile NUM_CORES=$(PNR_CORES) \
	      DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(abspath $(PNR_BUILD)/$(1)) finish \
	      > $(PNR_BUILD)/$(1)/watch.log; then \
	    tail -30 $(PNR_BUILD)/$(1)/flow.log; cat $(PNR_BUILD)/$(1)/watch.log; \
	    echo "pnr-$(1): layout failed or stopped after $$$$(( $$$$(date +%s) - start )) s"; \
	    exit 1; \
	  fi; \
	  sed 's/^watch/pnr-$(1)/' $(PNR_BUILD)/$(1)/watch.log; \
	  echo "pnr-$(1): layout took $$$$(( $$$$(date +%s) - start )) s"
	@$(MAKE) --no-print-directory pnr-check-$(1)
	@python3 syn/pnr/summary.py $(PNR_BUILD) $(1)

# Time the routed design at both corners and count unrouted nets
pnr-check-$(1):
	@echo "pnr-$(1): checking the routed design at both corners"
	@cd $(PNR_BUILD)/$(1) && PNR_RUN=$(1) PNR_ROOT=$(CURDIR) \
	  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	  WORK_HOME=$(abspath $(PNR_BUILD)/$(1)) PNR_TOP=$$(PNR_TOP_$(1)) \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr/check.tcl RUN_LOG_NAME_STEM=6_check run > $(abspath $(PNR_BUILD)/$(1))/check.log 2>&1 \
	  || { tail -20 $(PNR_BUILD)/$(1)/check.log; echo "pnr-$(1): check failed"; exit 1; }

endef

# reset simulation of one run: name
define PNR_RESET
pnr-reset-$(1):
	@python3 syn/pnr/reset_sim.py --run $(1) --top $$(PNR_TOP_$(1)) \
	  --netlist $(PNR_BUILD)/$(1)/results/asap7/$(1)/base/6_final.v \
	  --cells $(FLOW_HOME)/platforms/asap7/verilog/stdcell --out $(PNR_BUILD)/$(1)/reset \
	  --control $(PNR_CONTROL_$(1))
endef

$(foreach run,$(PNR_RUNS),$(eval $(call PNR_RUN,$(run))))
$(foreach run,$(PNR_RESET_RUNS),$(eval $(call PNR_RESET,$(run))))
