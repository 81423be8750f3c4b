# Unit synthesis and static timing on ASAP7

SYN_BUILD := $(BUILD)/syn
SYN_LANES ?= 4
SYN_TIMEOUT ?= 3600
SYN_MEMORY ?= 8192
SYN_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_WC_LIBS = $(sort $(wildcard $(SYN_LIB_DIR)/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*))
SYN_UNITS := csr fe tr win mimo err upd foe cpr dmap mon
SYN_EXTRA := mimo-lane upd-slice cpr-metric cpr-search cpr-search-group cpr-unwrap mimo-top upd-top
SYN_EXTRA += fe-dc fe-gain fe-skew fe-gs fe-pow fe-dual fe-slot-smp fe-slot-tap fe-slot-gs fe-top
SYN_EXTRA += tr-ted tr-farrow tr-farrow-pair tr-slot tr-top
SYN_EXTRA += cpr-sincos cpr-derot mon-sing mon-snr
SYN_EXTRA += win-comp
SYN_EXTRA += foe-est-smp foe-est-pair

# Runs that ABC maps with the area script of the flow, which takes a fraction
# of the time of the speed script on a very wide netlist
SYN_ABC_AREA ?=

# Tap table of a run (ref, prod or test), and further defines
SYN_TAPS ?= ref
SYN_DEFINES ?=
SYN_TAPS_FILE = rtl/include/zr_taps_$(SYN_TAPS).vh
SYN_TAPS_DEFINE_ref := -DZR_CFG_TAPS_REF
SYN_TAPS_DEFINE_prod := -DZR_CFG_TAPS_PROD
SYN_TAPS_DEFINE_test := -DZR_CFG_TAPS_TEST
ifeq ($(filter ref prod test,$(SYN_TAPS)),)
$(error SYN_TAPS must be ref, prod or test)
endif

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
SYN_TOP_cpr-search-group := zr_cpr_search_group
SYN_LIST_cpr-search-group := rtl/cpr/zr_cpr.f
SYN_TOP_cpr-unwrap := zr_cpr_unwrap
SYN_LIST_cpr-unwrap := rtl/cpr/zr_cpr.f
SYN_TOP_mimo-top := zr_mimo
SYN_LIST_mimo-top := rtl/mimo/zr_mimo.f
SYN_TOP_upd-top := zr_upd
SYN_LIST_upd-top := rtl/upd/zr_upd.f
SYN_TOP_win-comp := zr_win_comp
SYN_LIST_win-comp := rtl/win/zr_win.f

# Tiles of zr_fe and zr_tr for the full-size run, each module as it stands
SYN_TOP_fe-dc := zr_fe_dc
SYN_TOP_fe-gain := zr_fe_gain
SYN_TOP_fe-skew := zr_fe_skew
SYN_TOP_fe-gs := zr_fe_gs
SYN_TOP_fe-slot-smp := zr_fe_dual_smp
SYN_TOP_fe-slot-tap := zr_fe_dual_tap
SYN_TOP_fe-slot-gs := zr_fe_dual_gs
SYN_TOP_fe-pow := zr_fe_pow
SYN_TOP_fe-dual := zr_fe_dual
SYN_TOP_fe-top := zr_fe
SYN_TOP_tr-ted := zr_tr_ted
SYN_TOP_tr-farrow := zr_tr_farrow
SYN_TOP_tr-farrow-pair := zr_tr_farrow_pair
SYN_TOP_tr-slot := zr_tr_dual_slot
SYN_TOP_tr-top := zr_tr
$(foreach run,fe-dc fe-gain fe-skew fe-gs fe-pow fe-dual fe-slot-smp fe-slot-tap fe-slot-gs \
  fe-top,$(eval SYN_LIST_$(run) := rtl/fe/zr_fe.f))
$(foreach run,tr-ted tr-farrow tr-farrow-pair tr-slot tr-top,$(eval SYN_LIST_$(run) := rtl/tr/zr_tr.f))

# Tiles of zr_cpr and zr_mon for the full-size run
SYN_TOP_cpr-sincos := zr_sincos
SYN_TOP_cpr-derot := zr_derot
SYN_TOP_mon-sing := zr_mon_sing
SYN_TOP_mon-snr := zr_mon_snr
$(foreach run,cpr-sincos cpr-derot,$(eval SYN_LIST_$(run) := rtl/foe/zr_foe.f))
$(foreach run,mon-sing mon-snr,$(eval SYN_LIST_$(run) := rtl/mon/zr_mon.f))

# Tiles of zr_foe, which also takes the zr_sincos and zr_derot tiles of zr_cpr
SYN_TOP_foe-est-smp := zr_foe_est_smp
SYN_TOP_foe-est-pair := zr_foe_est_pair
$(foreach run,foe-est-smp foe-est-pair,$(eval SYN_LIST_$(run) := rtl/foe/zr_foe.f))

# Single sources that a unit takes from outside its own list
$(foreach unit,$(SYN_UNITS) $(SYN_EXTRA),$(eval SYN_SRC_$(unit) :=))
SYN_SRC_mon := rtl/common/zr_recip.v
SYN_SRC_mon-snr := rtl/common/zr_recip.v
SYN_SRC_tr := rtl/common/zr_dual_track.v
SYN_SRC_tr-top := rtl/common/zr_dual_track.v

# Modules left as black boxes and timed through an abstract of their tile
$(foreach unit,$(SYN_UNITS) $(SYN_EXTRA),$(eval SYN_BLACKBOX_$(unit) :=))
SYN_BLACKBOX_cpr := zr_cpr_metric zr_cpr_search_group zr_sincos zr_derot
SYN_BLACKBOX_cpr-search := zr_cpr_search_group
SYN_BLACKBOX_mimo-top := zr_mimo_dot
SYN_BLACKBOX_upd-top := zr_upd_coef zr_upd_reinit
SYN_BLACKBOX_fe-top := zr_fe_dc zr_fe_gain zr_fe_skew zr_fe_gs zr_fe_pow zr_fe_dual
SYN_BLACKBOX_tr-top := zr_tr_ted zr_tr_farrow zr_tr_dual_slot
SYN_BLACKBOX_mon := zr_mon_sing zr_mon_snr
SYN_BLACKBOX_foe := zr_foe_est_smp zr_foe_est_pair zr_sincos zr_derot

# Black boxes that the front end reads as stubs of their ports. Slang
# elaborates the body of a black box all the same, which took 1.9 GB for
# mimo-top at 13 lanes against 56 MB with the stubs.
$(foreach unit,$(SYN_UNITS) $(SYN_EXTRA),$(eval SYN_STUB_$(unit) :=))
SYN_STUB_mimo-top := zr_mimo_dot
SYN_STUB_cpr := zr_cpr_metric zr_cpr_search_group zr_sincos zr_derot
SYN_STUB_mon := zr_mon_sing zr_mon_snr
SYN_STUB_foe := $(SYN_BLACKBOX_foe)
SYN_STUB_cpr-search := zr_cpr_search_group
SYN_STUB_upd-top := zr_upd_coef zr_upd_reinit
SYN_STUB_fe-top := $(SYN_BLACKBOX_fe-top)
SYN_STUB_tr-top := $(SYN_BLACKBOX_tr-top)

# Modules mapped as their own hierarchy, by name prefix
$(foreach unit,$(SYN_UNITS) $(SYN_EXTRA),$(eval SYN_KEEP_$(unit) :=))
SYN_KEEP_fe := zr_fe_dc zr_fe_gain zr_fe_skew zr_fe_gs zr_fe_dual_smp zr_fe_dual_tap zr_fe_dual_gs
SYN_KEEP_tr := zr_tr_ted zr_tr_farrow_pair zr_tr_dual_slot
SYN_KEEP_win := zr_win_pick zr_win_lane
SYN_KEEP_win-comp := $(SYN_KEEP_win)
SYN_KEEP_dmap := zr_dmap_lane
SYN_KEEP_mon-sing := zr_mon_sing_lane
SYN_KEEP_mon-snr := zr_mon_snr_pair
# The per-sample, per-term and per-group modules of the wide tiles, which
# ABC maps once for all their identical instances
SYN_KEEP_fe-skew := zr_fe_skew_filter
SYN_KEEP_fe-gs := zr_fe_gs_scale zr_fe_gs_square
SYN_KEEP_fe-pow := zr_fe_pow_square
SYN_KEEP_fe-dual := zr_fe_dual_lane zr_fe_dual_smp zr_fe_dual_tap zr_fe_dual_gs
SYN_KEEP_tr-ted := zr_tr_ted_term
SYN_KEEP_tr-farrow := zr_tr_farrow_group

# Limit on a memory that synthesis maps to logic, raised for constant tables
$(foreach unit,$(SYN_UNITS) $(SYN_EXTRA),$(eval SYN_ROM_BITS_$(unit) := 4096))
SYN_ROM_BITS_fe := 8192
# Yosys takes an array of zr_mon_sing (6,448 bits at 52 lanes) and the data
# delay of zr_cpr (39,936 bits) for memories. Both are mapped to flip-flops.
SYN_ROM_BITS_cpr := 40960
SYN_ROM_BITS_mon-sing := 8192
$(foreach run,fe-dc fe-gain fe-skew fe-gs fe-top cpr-metric cpr-search,$(eval SYN_ROM_BITS_$(run) := 8192))
# At 52 lanes Yosys also takes an array of zr_tr (9,984 bits) for a memory
SYN_ROM_BITS_tr-top := 16384
# The data delay of zr_foe (9,984 bits at 52 lanes) is mapped to flip-flops too
SYN_ROM_BITS_foe := 16384

# Register name prefixes of the pipeline stages of a tile. Synthesis may name
# the tap register of zr_upd_coef after the output it drives, hence tap_.
SYN_STAGES_mimo := dot_taps_q|dot_xi_q|dot_xq_q|dot_yi_q|dot_yq_q g_group[ dot_z
SYN_STAGES_upd := s1_ s2_ s3_ s4_ h_|tap_|sat
SYN_STAGES_upd-top := u_win.slot_ ev_line

# Print the parameters of each run, set for the tiles as their parents set them
$(foreach unit,$(SYN_UNITS) $(SYN_EXTRA),$(eval SYN_PARAMS_$(unit) := true))
SYN_PARAMS_mimo := echo FILT_PAIR 0 IMAG 0
SYN_PARAMS_upd := python3 syn/coef_params.py $(SYN_TAPS_FILE)
SYN_PARAMS_mimo-lane := python3 syn/lane_params.py $(SYN_TAPS_FILE)
SYN_PARAMS_upd-slice := echo FILT 0
# The search as zr_cpr sets it at SYN_LANES, and the unwrap of the 52-lane product
SYN_PARAMS_cpr-search := echo GROUPS $(shell echo $$(( $(SYN_LANES) / 4 ))) SCORED 4 \
  AHEAD $(shell echo $$(( (48 + $(SYN_LANES) - 1) / $(SYN_LANES) ))) WIN_HALF 12
SYN_PARAMS_cpr-search-group := echo SCORED 4 WIN_HALF 12
SYN_PARAMS_cpr-unwrap := echo GROUPS 13

.PHONY: syn-all syn-check
.PHONY: $(addprefix syn-,$(SYN_UNITS) $(SYN_EXTRA))
.PHONY: $(addprefix sta-,$(SYN_UNITS) $(SYN_EXTRA))
.PHONY: $(addprefix time-,$(SYN_UNITS) $(SYN_EXTRA))

# Check that the flow and the slow-corner libraries are there
syn-check:
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "syn: FLOW_HOME does not point at the OpenROAD flow scripts"; exit 1; fi
	@if [ "$(words $(SYN_WC_LIBS))" -ne 5 ]; then \
	  echo "syn: expected 5 slow-corner RVT libraries, found $(words $(SYN_WC_LIBS))"; exit 1; fi
	@for tool in yosys openroad sta python3; do \
	  command -v $$tool >/dev/null || { echo "syn: missing tool $$tool"; exit 1; }; done

# Tiles that write a timing abstract for their parents, and the tiles that a
# parent takes as abstracts, as module=run
SYN_TILES := cpr-metric cpr-search-group mimo upd upd-reinit
SYN_TILES += fe-dc fe-gain fe-skew fe-gs fe-pow fe-dual fe-slot-smp fe-slot-tap fe-slot-gs
SYN_TILES += tr-ted tr-farrow tr-slot
SYN_TILES += cpr-sincos cpr-derot mon-sing mon-snr foe-est-smp foe-est-pair
$(foreach unit,$(SYN_UNITS) $(SYN_EXTRA),$(eval SYN_ABSTRACT_$(unit) :=))
SYN_ABSTRACT_cpr := zr_cpr_metric=cpr-metric zr_cpr_search_group=cpr-search-group \
  zr_sincos=cpr-sincos zr_derot=cpr-derot
SYN_ABSTRACT_mon := zr_mon_sing=mon-sing zr_mon_snr=mon-snr
SYN_ABSTRACT_foe := zr_foe_est_smp=foe-est-smp zr_foe_est_pair=foe-est-pair \
  zr_sincos=cpr-sincos zr_derot=cpr-derot
SYN_ABSTRACT_cpr-search := zr_cpr_search_group=cpr-search-group
SYN_ABSTRACT_mimo-top := zr_mimo_dot=mimo
SYN_ABSTRACT_upd-top := zr_upd_coef=upd zr_upd_reinit=upd-reinit
SYN_ABSTRACT_fe-top := zr_fe_dc=fe-dc zr_fe_gain=fe-gain zr_fe_skew=fe-skew zr_fe_gs=fe-gs \
  zr_fe_pow=fe-pow zr_fe_dual=fe-dual
SYN_ABSTRACT_tr-top := zr_tr_ted=tr-ted zr_tr_farrow=tr-farrow zr_tr_dual_slot=tr-slot

# Write the abstract of a timed tile: run
define SYN_ABSTRACT_TILE
SYN_TOP=$(SYN_TOP_$(1)) SYN_LIBS="$(SYN_WC_LIBS)" SYN_SDC=$(CURDIR)/syn/constraints.sdc \
	  SYN_NETLIST=$(SYN_BUILD)/$(1)/results/asap7/$(1)/base/1_2_yosys.v SYN_OUT=$(SYN_BUILD)/$(1)/abstract.txt \
	  sta -no_init -no_splash -exit syn/abstract.tcl > $(SYN_BUILD)/$(1)/abstract.log 2>&1 \
	  || { tail -20 $(SYN_BUILD)/$(1)/abstract.log; echo "sta-$(1): abstract failed"; exit 1; }; \
	  grep "^abstract:" $(SYN_BUILD)/$(1)/abstract.log
endef

# Write the Liberty abstracts of the black boxes of a parent: run
define SYN_ABSTRACT_LIB
for tile in $(foreach item,$(SYN_ABSTRACT_$(1)),$(lastword $(subst =, ,$(item)))); do \
	  [ -f $(SYN_BUILD)/$$$$tile/abstract.txt ] || { echo "sta-$(1): no abstract of $$$$tile, run make sta-$$$$tile"; exit 1; }; done; \
	  python3 syn/abstract_lib.py --types $(SYN_BUILD)/$(1)/results/asap7/$(1)/base/blackboxes.json \
	    --abstract $(foreach item,$(SYN_ABSTRACT_$(1)),$(firstword $(subst =, ,$(item)))=$(SYN_BUILD)/$(lastword $(subst =, ,$(item)))/abstract.txt) \
	    --name $(subst -,_,$(1))_abstracts --out $(SYN_BUILD)/$(1)/abstracts.lib | sed 's/^/sta-$(1): /'
endef

# Goal of the flow: a run with black boxes stops at the netlist, because the
# flow database has no layout view of an abstract
SYN_GOAL = $(if $(SYN_BLACKBOX_$(1)),$(abspath $(SYN_BUILD)/$(1))/results/asap7/$(1)/base/1_2_yosys.v,synth)

# synthesis and timing of one unit: name
define SYN_UNIT
syn-$(1): syn-check
	@echo "syn-$(1): synthesizing $(SYN_TOP_$(1)) at $(SYN_LANES) lanes, $(SYN_TAPS) tap table"
	@rm -rf $(SYN_BUILD)/$(1) && mkdir -p $(SYN_BUILD)/$(1)
	@echo "syn-$(1): $(SYN_LANES) lanes, $(SYN_TAPS) tap table, defines $(or $(strip $(SYN_TAPS_DEFINE_$(SYN_TAPS)) $(SYN_DEFINES)),none), $(if $(filter $(1),$(SYN_ABC_AREA)),area,speed) script, commit $$$$(git rev-parse --short HEAD)$$$$(git diff --quiet HEAD -- rtl || echo ' with local RTL changes')" \
	  | tee $(SYN_BUILD)/$(1)/config.txt
	@params="$$$$($(SYN_PARAMS_$(1)))" || exit 1; \
	  echo "syn-$(1): parameters: $$$${params:-none}"; \
	  echo "syn-$(1): log in $(SYN_BUILD)/$(1)/synth.log"; \
	  export SYN_ROOT=$(CURDIR) SYN_UNIT=$(1) SYN_TOP=$(SYN_TOP_$(1)) SYN_LANES=$(SYN_LANES); \
	  export SYN_PARAMS="$$$$params" SYN_KEEP="$(SYN_KEEP_$(1))" TMPDIR=/tmp; \
	  export SYN_DEFINES="$(strip $(SYN_TAPS_DEFINE_$(SYN_TAPS)) $(SYN_DEFINES))"; \
	  export SYN_BLACKBOXES="$(SYN_BLACKBOX_$(1))"; \
	  export SYN_ROM_BITS=$(or $(SYN_ROM_BITS_$(1)),4096); \
	  files="$$$$(sed -e '/^\s*$$$$/d' -e 's|^|$(CURDIR)/|' $(SYN_LIST_$(1)) | tr '\n' ' ') \
	    $(addprefix $(CURDIR)/,$(SYN_SRC_$(1)))"; \
	  $(if $(SYN_STUB_$(1)),files="$$$$(python3 syn/stub.py --out $(SYN_BUILD)/$(1)/stubs \
	    $(addprefix --module ,$(SYN_STUB_$(1))) $$$$files)" || exit 1;) \
	  export SYN_FILES="$$$$files"; \
	  start=$$$$(date +%s); \
	  if ! python3 syn/watch.py --limit-s $(SYN_TIMEOUT) --limit-mb $(SYN_MEMORY) \
	      --log $(SYN_BUILD)/$(1)/synth.log --samples $(SYN_BUILD)/$(1)/memory.txt -- \
	      $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	      DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(SYN_BUILD)/$(1)) \
	      ABC_AREA=$(if $(filter $(1),$(SYN_ABC_AREA)),1,0) $(call SYN_GOAL,$(1)) \
	      > $(SYN_BUILD)/$(1)/watch.log; then \
	    tail -30 $(SYN_BUILD)/$(1)/synth.log; cat $(SYN_BUILD)/$(1)/watch.log; \
	    echo "syn-$(1): synthesis failed or stopped after $$$$(( $$$$(date +%s) - start )) s"; \
	    exit 1; \
	  fi; \
	  sed 's/^watch/syn-$(1)/' $(SYN_BUILD)/$(1)/watch.log; \
	  echo "syn-$(1): synthesis took $$$$(( $$$$(date +%s) - start )) s"
	@python3 syn/summary.py cells $(1) $(SYN_BUILD)/$(1)

sta-$(1): syn-$(1)
	@$(MAKE) --no-print-directory time-$(1)

time-$(1):
	@[ -f $(SYN_BUILD)/$(1)/results/asap7/$(1)/base/1_2_yosys.v ] \
	  || { echo "sta-$(1): no netlist in $(SYN_BUILD)/$(1)"; exit 1; }
	@$(if $(SYN_ABSTRACT_$(1)),$(call SYN_ABSTRACT_LIB,$(1)))
	@echo "sta-$(1): timing $(SYN_TOP_$(1)) at the slow corner"
	@SYN_TOP=$(SYN_TOP_$(1)) SYN_LIBS="$(SYN_WC_LIBS) $(SYN_MODEL_LIBS_$(1)) $(if $(SYN_ABSTRACT_$(1)),$(SYN_BUILD)/$(1)/abstracts.lib)" \
	  SYN_SDC=$(CURDIR)/syn/constraints.sdc SYN_BOX_LIST=$(if $(SYN_ABSTRACT_$(1)),$(SYN_BUILD)/$(1)/abstracts.cells) \
	  SYN_STAGES="$(SYN_STAGES_$(1))" \
	  SYN_NETLIST=$(SYN_BUILD)/$(1)/results/asap7/$(1)/base/1_2_yosys.v \
	  SYN_OUT=$(SYN_BUILD)/$(1) \
	  sta -no_init -no_splash -exit syn/sta.tcl > $(SYN_BUILD)/$(1)/sta.log 2>&1 \
	  || { tail -20 $(SYN_BUILD)/$(1)/sta.log; echo "sta-$(1): timing failed"; exit 1; }
	@grep "^sta:" $(SYN_BUILD)/$(1)/sta.log
	@$(if $(filter $(1),$(SYN_TILES)),$(call SYN_ABSTRACT_TILE,$(1)))
	@python3 syn/summary.py timing $(1) $(SYN_BUILD)/$(1)
endef

$(foreach unit,$(SYN_UNITS) $(SYN_EXTRA),$(eval $(call SYN_UNIT,$(unit))))

# A parent synthesizes the tiles of its abstracts first, unless
# SYN_REUSE_TILES is set, which takes the abstracts already in SYN_BUILD
SYN_REUSE_TILES ?=
syn-cpr: $(if $(SYN_REUSE_TILES),,sta-cpr-metric sta-cpr-search-group sta-cpr-sincos sta-cpr-derot)
syn-mon: $(if $(SYN_REUSE_TILES),,sta-mon-sing sta-mon-snr)
syn-foe: $(if $(SYN_REUSE_TILES),,sta-foe-est-smp sta-foe-est-pair sta-cpr-sincos sta-cpr-derot)
syn-cpr-search: $(if $(SYN_REUSE_TILES),,sta-cpr-search-group)
syn-mimo-top: $(if $(SYN_REUSE_TILES),,sta-mimo)
syn-upd-top: $(if $(SYN_REUSE_TILES),,sta-upd sta-upd-reinit)
syn-fe-top: $(if $(SYN_REUSE_TILES),,$(addprefix sta-,fe-dc fe-gain fe-skew fe-gs fe-pow fe-dual))
syn-tr-top: $(if $(SYN_REUSE_TILES),,sta-tr-ted sta-tr-farrow sta-tr-slot)

# Time every unit, the longest first, carry on past a failure, then tabulate
SYN_ALL_ORDER := cpr tr fe mimo upd err foe mon win dmap csr
syn-all:
	@status=0; \
	$(MAKE) --no-print-directory -k $(addprefix sta-,$(SYN_ALL_ORDER)) || status=1; \
	python3 syn/summary.py table $(SYN_BUILD) $(SYN_UNITS) || status=1; \
	exit $$status

# Tabulate unit folders that are already built, without running them again
SYN_SUMMARY_UNITS ?= $(SYN_UNITS)
.PHONY: syn-summary
syn-summary:
	@python3 syn/summary.py table $(SYN_BUILD) $(SYN_SUMMARY_UNITS)

# zr_mimo with its lanes replaced by a timing model of the zr_mimo_dot tile,
# which times the alternate-window selection in front of the lanes
SYN_TOP_mimo-select := zr_mimo
SYN_LIST_mimo-select := rtl/mimo/zr_mimo.f
SYN_PARAMS_mimo-select := true
SYN_BLACKBOX_mimo-select := zr_mimo_lane
SYN_MODEL_LIBS_mimo-select = $(abspath $(SYN_BUILD)/mimo-model/zr_mimo_lane.lib)
SYN_MODEL_DIR := $(SYN_BUILD)/mimo-model
$(eval $(call SYN_UNIT,mimo-select))
.PHONY: syn-mimo-select sta-mimo-select mimo-model
syn-mimo-select: mimo-model

# Model a lane as four tiles: the setup of the tile inputs, four times their load
mimo-model:
	@grep -q "^syn-mimo: $(SYN_LANES) lanes, $(SYN_TAPS) tap table" $(SYN_BUILD)/mimo/config.txt 2>/dev/null \
	  && [ -f $(SYN_BUILD)/mimo/timing.txt ] \
	  || { echo "mimo-model: run make sta-mimo with SYN_LANES=$(SYN_LANES) SYN_TAPS=$(SYN_TAPS) first"; exit 1; }
	@rm -rf $(SYN_MODEL_DIR) && mkdir -p $(SYN_MODEL_DIR)
	@echo "mimo-model: reading the input setup of the zr_mimo_dot tile"
	@SYN_TOP=zr_mimo_dot SYN_LIBS="$(SYN_WC_LIBS)" SYN_SDC=$(CURDIR)/syn/constraints.sdc \
	  SYN_NETLIST=$(SYN_BUILD)/mimo/results/asap7/mimo/base/1_2_yosys.v \
	  SYN_IO_PORTS="dot_xi dot_xq dot_yi dot_yq" SYN_OUT=$(SYN_MODEL_DIR)/tile_io.txt \
	  sta -no_init -no_splash -exit syn/tile_io.tcl > $(SYN_MODEL_DIR)/tile_io.log 2>&1 \
	  || { tail -20 $(SYN_MODEL_DIR)/tile_io.log; echo "mimo-model: tile timing failed"; exit 1; }
	@grep "^tile_io:" $(SYN_MODEL_DIR)/tile_io.log
	@echo "mimo-model: elaborating the ports of zr_mimo_lane"
	@params="$$(python3 syn/lane_params.py $(SYN_TAPS_FILE))" || exit 1; \
	  yosys -q -l $(SYN_MODEL_DIR)/ports.log -p "read_slang -D SYNTHESIS --ignore-assertions \
	    -DZR_CFG_LANES=$(SYN_LANES) $(SYN_TAPS_DEFINE_$(SYN_TAPS)) $(SYN_DEFINES) -I rtl/include \
	    --top zr_mimo_lane --blackboxed-module zr_mimo_dot \
	    $$(echo $$params | awk '{print "-G " $$1 "=" $$2 " -G " $$3 "=" $$4}') \
	    $$(tr '\n' ' ' < rtl/mimo/zr_mimo.f); write_json $(SYN_MODEL_DIR)/ports.json" \
	  || { echo "mimo-model: yosys failed"; exit 1; }
	@python3 syn/block_model.py --ports $(SYN_MODEL_DIR)/ports.json --module zr_mimo_lane \
	  --io $(SYN_MODEL_DIR)/tile_io.txt --timed lane_xi lane_xq lane_yi lane_yq --fanout 4 \
	  --out $(SYN_MODEL_DIR)/zr_mimo_lane.lib

# Full-size synthesis: every unit at 52 lanes, each parent after the tiles it
# takes as abstracts, then one table of the cells and the worst slack. The
# small units go first, so that a long run leaves the most figures. Every run
# maps with the area script, because the speed script ran past an hour on
# zr_win at 52 lanes. Three runs go at once, so that their memory limits
# sum to 18,000 MB.
SYNTH_BUILD ?= $(BUILD)/synth
SYNTH_LANES := 52
SYNTH_JOBS ?= 3
SYNTH_MEMORY ?= 6000
SYNTH_RUNS ?= csr win err tr-top fe-top dmap foe mon cpr mimo-top upd-top
SYNTH_TILE_RUNS := cpr-metric cpr-search-group mimo upd upd-reinit
SYNTH_TILE_RUNS += fe-dc fe-gain fe-skew fe-gs fe-pow fe-dual fe-slot-smp fe-slot-tap fe-slot-gs
SYNTH_TILE_RUNS += tr-ted tr-farrow tr-slot
SYNTH_TILE_RUNS += cpr-sincos cpr-derot mon-sing mon-snr foe-est-smp foe-est-pair
SYNTH_ABC_AREA ?= $(SYNTH_RUNS) $(SYNTH_TILE_RUNS)
SYNTH_FROM ?=
SYNTH_ARGS = SYN_LANES=$(SYNTH_LANES) SYN_BUILD=$(SYNTH_BUILD) SYN_MEMORY=$(SYNTH_MEMORY) \
  SYN_ABC_AREA="$(SYNTH_ABC_AREA)"
SYNTH_TABLE = python3 syn/synth_table.py $(SYNTH_BUILD) $(addprefix --from ,$(SYNTH_FROM))

.PHONY: synth synth-table
synth: syn-check
	@echo "synth: $(SYNTH_LANES) lanes into $(SYNTH_BUILD), $(SYNTH_JOBS) runs at once"
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(SYNTH_JOBS) $(SYNTH_ARGS) $(addprefix sta-,$(SYNTH_RUNS)) \
	  || status=1; \
	$(SYNTH_TABLE) || status=1; \
	exit $$status

# Print the table again from the runs already in SYNTH_BUILD and SYNTH_FROM
synth-table:
	@$(SYNTH_TABLE)
