# Unit layout on ASAP7, outside the regression

PNR_BUILD := $(BUILD)/pnr
PNR_LANES ?= 4
PNR_TIMEOUT ?= 14400

# Slots of make pnr, each with the cores and memory limit of one run. A run
# in PNR_LARGE takes PNR_LARGE_SLOTS slots and their memory together, and
# only one large run goes at a time. The limits of the runs that go at once
# therefore sum to PNR_JOBS x PNR_MEMORY at most (18,000 MB). A large run
# also takes the cores that no slot has, since large runs are laid out one
# after another and so take the longest.
PNR_JOBS ?= 3
PNR_NPROC := $(shell nproc)
PNR_CORES ?= $(shell cores=$$(( $(PNR_NPROC) / $(PNR_JOBS) )); echo $$(( cores > 0 ? cores : 1 )))
PNR_MEMORY ?= 6000
PNR_LARGE_SLOTS ?= 2
PNR_LARGE_SHARE = $(shell echo $$(( $(PNR_LARGE_SLOTS) < $(PNR_JOBS) ? $(PNR_LARGE_SLOTS) : $(PNR_JOBS) )))
PNR_LARGE_CORES = $(shell share=$$(( $(PNR_LARGE_SHARE) * $(PNR_CORES) )); \
  left=$$(( $(PNR_NPROC) - ($(PNR_JOBS) - $(PNR_LARGE_SHARE)) * $(PNR_CORES) )); echo $$(( left > share ? left : share )))
PNR_RUN_CORES = $(if $(filter $(1),$(PNR_LARGE)),$(PNR_LARGE_CORES),$(PNR_CORES))
PNR_RUN_MEMORY = $(if $(filter $(1),$(PNR_LARGE)),$(shell echo $$(( $(PNR_LARGE_SHARE) * $(PNR_MEMORY) ))),$(PNR_MEMORY))
PNR_UTILIZATION ?= 40
PNR_DENSITY ?= 0.60

# A run with more pins than the edge of its core can take sets its own
# utilization in PNR_UTILIZATION_<run>

# Run the flow with jemalloc where it is installed. With the allocator of
# the C library, detailed routing keeps the memory it frees: foe-nco grew
# past 4.2 GB in its last routing iteration and was stopped, and with
# jemalloc it finished at a peak of 2.9 GB. Set PNR_PRELOAD empty to run
# without it.
PNR_PRELOAD ?= $(if $(shell ldconfig -p 2>/dev/null | grep -F libjemalloc.so.2),libjemalloc.so.2)

# Keep a run's folder, so that the flow starts after its last finished step.
# Touch no source or constraint file before a resume, or the flow starts over.
PNR_RESUME ?= 0

# Flow target a layout stops after. The routed design is checked only after
# finish.
PNR_STAGE ?= finish

# Runs: units laid out whole at 4 lanes, tiles of the larger units, and the
# rest of each larger unit with its tiles as black boxes
PNR_RUNS := csr win dmap upd-coef cpr-metric fe-smp fe-tap fe-gs tr-slot tr-farrow-pair tr-ted
PNR_RUNS += mon-sing-lane mon-snr foe-est-smp foe-est-pair foe-cordic foe-nco foe-derot err-amp
PNR_RUNS += mimo-dot cpr-search mimo-group cpr-sum win-comp win-top
PNR_RUNS += mon-top foe-top err-top mimo-top upd-top cpr-top fe-top tr-top
PNR_RUNS += err-slot upd-win upd-reinit-tap upd-recip upd-reinit upd-host
PNR_RUNS += fe-dc fe-gain fe-skew fe-gs-smp fe-gs-acc fe-pow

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
$(eval $(call PNR_FROM_SYN,mimo-dot,mimo))
$(eval $(call PNR_FROM_SYN,cpr-search,cpr-search))
$(eval $(call PNR_FROM_SYN,mimo-top,mimo-top))
$(eval $(call PNR_FROM_SYN,upd-top,upd-top))
$(eval $(call PNR_FROM_SYN,cpr-top,cpr))
$(eval $(call PNR_FROM_SYN,fe-top,fe-top))
$(eval $(call PNR_FROM_SYN,tr-top,tr-top))
$(eval $(call PNR_FROM_SYN,fe-dc,fe-dc))
$(eval $(call PNR_FROM_SYN,fe-gain,fe-gain))
$(eval $(call PNR_FROM_SYN,fe-skew,fe-skew))

# Modules of zr_mon, zr_foe and zr_err, which take no parameters
PNR_TOP_mon-sing-lane := zr_mon_sing_lane
PNR_TOP_mon-snr := zr_mon_snr
PNR_TOP_mon-top := zr_mon
PNR_TOP_foe-est-smp := zr_foe_est_smp
PNR_TOP_foe-est-pair := zr_foe_est_pair
PNR_TOP_foe-cordic := zr_cordic
PNR_TOP_foe-nco := zr_foe_nco
PNR_TOP_foe-derot := zr_derot
PNR_TOP_foe-top := zr_foe
PNR_TOP_err-amp := zr_err_amp
PNR_TOP_err-slot := zr_err_slot
PNR_TOP_err-top := zr_err
$(foreach run,mon-sing-lane mon-snr mon-top,$(eval PNR_LIST_$(run) := rtl/mon/zr_mon.f))
$(foreach run,mon-sing-lane mon-snr mon-top,$(eval PNR_SRC_$(run) := rtl/common/zr_recip.v))
$(foreach run,foe-est-smp foe-est-pair foe-cordic foe-nco foe-derot foe-top, \
  $(eval PNR_LIST_$(run) := rtl/foe/zr_foe.f))
$(foreach run,err-amp err-slot err-top,$(eval PNR_LIST_$(run) := rtl/err/zr_err.f))
$(foreach run,mon-sing-lane mon-snr mon-top foe-est-smp foe-est-pair foe-cordic foe-nco foe-derot foe-top \
  err-amp err-slot err-top,$(eval PNR_PARAMS_$(run) := true))

# Window delay of zr_upd, and zr_upd_reinit with its tap stage and
# reciprocal, which take the parameters that zr_upd_reinit sets
PNR_TOP_upd-win := zr_upd_win
PNR_TOP_upd-reinit := zr_upd_reinit
PNR_TOP_upd-reinit-tap := zr_upd_reinit_tap
PNR_TOP_upd-recip := zr_recip
PNR_TOP_upd-host := zr_upd_host
$(foreach run,upd-win upd-reinit upd-reinit-tap upd-recip upd-host,$(eval PNR_LIST_$(run) := rtl/upd/zr_upd.f))
$(foreach run,upd-win upd-reinit upd-reinit-tap upd-host,$(eval PNR_PARAMS_$(run) := true))
PNR_PARAMS_upd-recip := echo DEN_W 16 QUO_W 16 POW 29

# Tap groups of zr_mimo_dot, laid out with the parameters of the first group
# of its first variant. With the reference table every group has the same
# ports and logic, except that the groups of IMAG 1 subtract no product.
PNR_TOP_mimo-group := zr_mimo_group
PNR_LIST_mimo-group := rtl/mimo/zr_mimo.f
PNR_PARAMS_mimo-group := echo FILT_PAIR 0 IMAG 0 GROUP 0 COEFS 6

# Window sums of zr_cpr_search, eight test phases each, as zr_cpr sets them
PNR_TOP_cpr-sum := zr_cpr_search_sum
PNR_LIST_cpr-sum := rtl/cpr/zr_cpr.f
PNR_PARAMS_cpr-sum := echo SCORED 4 WIN_HALF 12 TESTS 8

# zr_win passes one window element from its input to its output without a
# register at 4 lanes, so it is laid out at 8 lanes, as its chapter requires
PNR_LANES_win := 8

# Component windows of zr_win, and zr_win with them as black boxes. The whole
# unit is over the budget at 8 lanes.
PNR_TOP_win-comp := zr_win_comp
PNR_TOP_win-top := zr_win
$(foreach run,win-comp win-top,$(eval PNR_LIST_$(run) := rtl/win/zr_win.f))
$(foreach run,win-comp win-top,$(eval PNR_PARAMS_$(run) := true))
$(foreach run,win-comp win-top,$(eval PNR_LANES_$(run) := 8))

# zr_win_comp has 3,541 pins, more than the edge of its core takes at the
# default utilization
PNR_UTILIZATION_win-comp := 34

# zr_win has about 13,800 pins at 8 lanes, almost all of them wired
# straight to its component windows, so its core is sized by its edge
PNR_UTILIZATION_win-top := 22

# zr_upd_win has 6,644 pins, for which the pin placer needs a die perimeter
# of 638 um, about 26 % utilization
PNR_UTILIZATION_upd-win := 24

# zr_upd_host has 5,469 pins, for which the pin placer needs a die
# perimeter of 525 um, and 20 % leaves 5,660 pin slots
PNR_UTILIZATION_upd-host := 20

# A run whose ports almost all wire straight to its tiles takes no port
# buffers. Global placement of the 13,800 port buffers of win-top did not
# converge (overflow 0.34 to 0.73), and the resizer still buffers a long
# port net after placement.
PNR_DONT_BUFFER_PORTS_win-top := 1

# Slot tiles of the dual paths, a sample pair of a Farrow filter and the
# Gardner detector, which take no parameters
PNR_TOP_fe-smp := zr_fe_dual_smp
PNR_TOP_fe-tap := zr_fe_dual_tap
PNR_TOP_fe-gs := zr_fe_dual_gs
PNR_TOP_tr-slot := zr_tr_dual_slot
PNR_TOP_tr-farrow-pair := zr_tr_farrow_pair
PNR_TOP_tr-ted := zr_tr_ted
$(foreach run,fe-smp fe-tap fe-gs,$(eval PNR_LIST_$(run) := rtl/fe/zr_fe.f))
$(foreach run,tr-slot tr-farrow-pair tr-ted,$(eval PNR_LIST_$(run) := rtl/tr/zr_tr.f))
$(foreach run,fe-smp fe-tap fe-gs tr-slot tr-farrow-pair tr-ted,$(eval PNR_PARAMS_$(run) := true))

# Halves of the Gram-Schmidt stage of zr_fe: sample path, and block sums
# with the coefficient loop
PNR_TOP_fe-gs-smp := zr_fe_gs_smp
PNR_TOP_fe-gs-acc := zr_fe_gs_acc
$(foreach run,fe-gs-smp fe-gs-acc,$(eval PNR_LIST_$(run) := rtl/fe/zr_fe.f))
$(foreach run,fe-gs-smp fe-gs-acc,$(eval PNR_PARAMS_$(run) := true))

# Beat power of zr_fe, which takes no parameters
PNR_TOP_fe-pow := zr_fe_pow
PNR_LIST_fe-pow := rtl/fe/zr_fe.f
PNR_PARAMS_fe-pow := true

# Control outputs that must be known after reset, all of them in zr_csr.
# The metric, search, dot product, slot, Farrow pair, detector, derotator
# and NCO tiles, the lane, sample and pair tiles of zr_mon and zr_foe, the
# window delay of zr_upd and the tiles of zr_fe have data outputs only. A
# parent is simulated with the routed netlists of its tiles and of theirs.
PNR_RESET_RUNS := csr win dmap upd-coef err-amp foe-cordic mon-snr foe-top mon-top win-top tr-top
PNR_RESET_RUNS += err-top upd-recip upd-reinit-tap upd-reinit upd-top cpr-top mimo-top fe-top
PNR_CONTROL_csr := all
PNR_CONTROL_win := win_sb
PNR_CONTROL_dmap := fec_vld fec_idx dmap_sb
PNR_CONTROL_upd-coef := tap_re tap_im sat
PNR_CONTROL_err-amp := amp_offset
PNR_CONTROL_foe-cordic := cordic_out_vld cordic_out_tag
PNR_CONTROL_mon-snr := mon_llr_scale mon_llr_scale_cmt mon_blk_slips mon_snr_stb mon_eq_lock mon_car_lock
PNR_CONTROL_foe-top := foe_sb foe_freq
PNR_CONTROL_mon-top := mon_llr_scale mon_llr_scale_cmt mon_los mon_sing_req mon_blk_slips mon_eq_lock \
  mon_car_lock mon_tim_lock mon_sing_hold mon_snr_stb
PNR_CONTROL_win-top := win_sb
PNR_CONTROL_tr-top := tr_sb tr_sat tr_fine syn_phase syn_stb
PNR_CONTROL_err-top := err_sb err_ep err_rde err_rung
PNR_CONTROL_upd-recip := busy done
PNR_CONTROL_upd-reinit-tap := sat_cnt
PNR_CONTROL_upd-reinit := busy write sat_cnt
PNR_CONTROL_upd-top := upd_taps upd_taps_ep upd_taps_pre upd_taps_off upd_snap_seq upd_epoch upd_sat_cnt \
  upd_reinit_busy upd_reinit_done upd_reinit_sat
PNR_CONTROL_cpr-top := cpr_sb cpr_slip_cnt cpr_slip_idx
PNR_CONTROL_mimo-top := mimo_sb mimo_ep
PNR_CONTROL_fe-top := fe_sb fe_pow fe_sat

# Tiles left as black boxes in the rest of a unit, as module=run. Each tile
# enters as the abstract of its own routed run (pnr-abstract-<run>).
$(foreach run,$(PNR_RUNS),$(eval PNR_TILES_$(run) :=))
PNR_TILES_mon-top := zr_mon_sing_lane=mon-sing-lane zr_mon_snr=mon-snr
PNR_TILES_foe-top := zr_foe_est_smp=foe-est-smp zr_foe_est_pair=foe-est-pair zr_cordic=foe-cordic \
  zr_foe_nco=foe-nco zr_derot=foe-derot
PNR_TILES_err-top := zr_err_amp=err-amp zr_err_slot=err-slot
PNR_TILES_win-top := zr_win_comp=win-comp
PNR_TILES_mimo-dot := zr_mimo_group=mimo-group
PNR_TILES_mimo-top := zr_mimo_dot=mimo-dot
PNR_TILES_upd-top := zr_upd_coef=upd-coef zr_upd_reinit=upd-reinit zr_upd_win=upd-win zr_upd_host=upd-host
PNR_TILES_upd-reinit := zr_upd_reinit_tap=upd-reinit-tap zr_recip=upd-recip
PNR_TILES_cpr-search := zr_cpr_search_sum=cpr-sum
PNR_TILES_cpr-top := zr_cpr_metric=cpr-metric zr_cpr_search=cpr-search zr_derot=foe-derot
PNR_TILES_fe-top := zr_fe_dual_smp=fe-smp zr_fe_dual_tap=fe-tap zr_fe_dual_gs=fe-gs zr_fe_dc=fe-dc \
  zr_fe_gain=fe-gain zr_fe_skew=fe-skew zr_fe_gs_smp=fe-gs-smp zr_fe_gs_acc=fe-gs-acc zr_fe_pow=fe-pow
PNR_TILES_tr-top := zr_tr_dual_slot=tr-slot zr_tr_farrow_pair=tr-farrow-pair zr_tr_ted=tr-ted
PNR_TILE_MODULES = $(foreach item,$(PNR_TILES_$(1)),$(firstword $(subst =, ,$(item))))
PNR_TILE_RUNS = $(foreach item,$(PNR_TILES_$(1)),$(lastword $(subst =, ,$(item))))
PNR_TILE_RUNS_ALL = $(foreach run,$(call PNR_TILE_RUNS,$(1)),$(run) $(call PNR_TILE_RUNS_ALL,$(run)))
PNR_TILE_NETLISTS = $(foreach run,$(sort $(call PNR_TILE_RUNS_ALL,$(1))),$(PNR_BUILD)/$(run)/results/asap7/$(run)/base/6_final.v)
PNR_TILE_FILE = $(foreach item,$(PNR_TILES_$(1)),$(abspath $(PNR_BUILD))/$(lastword $(subst =, ,$(item)))/results/asap7/$(lastword $(subst =, ,$(item)))/base/$(firstword $(subst =, ,$(item)))$(2))

# Every run that a parent takes as a tile
PNR_TILE_LIST := $(sort $(foreach run,$(PNR_RUNS),$(call PNR_TILE_RUNS,$(run))))

# Whole units that the top level takes as blocks, laid out with the supply
# pins and routing layers of a tile
PNR_BLOCKS := csr

# Runs of make pnr. zr_win is laid out as win-comp and win-top, and the
# whole unit (win, 86,185 cells at 8 lanes in sta-win) is left to its own
# target.
PNR_OVER := win
PNR_GRAPH_RUNS := $(filter-out $(PNR_OVER),$(PNR_RUNS))

# Large runs: those above about 20,000 cells in their layout or Yosys
# counts (upd-win 27,576, upd-reinit-tap 34,876, fe-gs-smp 31,734,
# fe-gs-acc 31,755, fe-pow 30,836, upd-host 25,000 and mon-snr 41,816 from make
# pnr-synth-<run>), and every
# parent, whose die holds its tiles (foe-top passed 6.8 GB in detailed
# routing with 9,161 cells of its own before its cuts were spaced)
PNR_LARGE := dmap tr-ted upd-coef upd-win upd-reinit-tap cpr-metric win-comp fe-skew fe-gs-smp fe-gs-acc
PNR_LARGE += fe-pow upd-host mon-snr
PNR_LARGE += mon-top foe-top err-top win-top mimo-dot mimo-top upd-reinit upd-top cpr-search cpr-top
PNR_LARGE += fe-top tr-top

# Steps of a run in make pnr, its status and the lock files of the slots
PNR_STEPS = layout $(if $(filter $(1),$(PNR_TILE_LIST)),abstract) $(if $(filter $(1),$(PNR_RESET_RUNS)),reset)
PNR_STATUS := $(PNR_BUILD)/status
PNR_LOCKS := $(PNR_BUILD)/locks
PNR_SUBMAKE := $(MAKE)
PNR_EMPTY :=
PNR_COMMA := ,
PNR_SPACE := $(PNR_EMPTY) $(PNR_EMPTY)

.PHONY: pnr pnr-graph pnr-summary pnr-reset $(addprefix pnr-,$(PNR_RUNS)) $(addprefix pnr-check-,$(PNR_RUNS))
.PHONY: $(addprefix pnr-synth-,$(PNR_RUNS)) $(addprefix pnr-abstract-,$(PNR_RUNS))
.PHONY: $(addprefix pnr-reset-,$(PNR_RESET_RUNS)) $(addprefix pnr-graph-,$(PNR_GRAPH_RUNS))

# Lay out every run after its tiles, and fail unless every run, abstract and
# reset check passes. A target waiting for its slots holds no memory, so
# make may start twice as many targets as there are slots.
pnr: syn-check
	@if [ "$(PNR_STAGE)" != finish ]; then echo "pnr: PNR_STAGE is $(PNR_STAGE), and make pnr checks finished runs only"; exit 1; fi
	@rm -rf $(PNR_STATUS) && mkdir -p $(PNR_STATUS) $(PNR_LOCKS)
	@echo "pnr: $(words $(PNR_GRAPH_RUNS)) runs in $(PNR_JOBS) slots of $(PNR_CORES) cores and $(PNR_MEMORY) MB," \
	  "a large run in $(PNR_LARGE_SHARE) slots with $(PNR_LARGE_CORES) cores, status and logs in $(PNR_STATUS)"
	@$(MAKE) --no-print-directory -k -j$$(( 2 * $(PNR_JOBS) )) pnr-graph \
	  || echo "pnr: a step failed, or a run was not laid out because a tile failed"
	@python3 syn/pnr/summary.py --status $(PNR_STATUS) $(PNR_BUILD) \
	  $(foreach run,$(PNR_GRAPH_RUNS),$(run)$(if $(PNR_TILES_$(run)),=$(subst $(PNR_SPACE),$(PNR_COMMA),$(strip $(call PNR_TILE_RUNS,$(run))))))

# The parents with the longest chains of tiles come first, so that make
# starts their tiles first
pnr-graph: $(addprefix pnr-graph-,mimo-top cpr-top upd-top fe-top err-top tr-top $(PNR_GRAPH_RUNS))

# Wait for the slots of a run. A large run takes the large-run lock first,
# so that two large runs never hold part of their slots each and wait for
# the rest. Any other run queues for the first free slot, the last slot
# first. Without the queue, a target that make starts as another ends would
# take the freed slot ahead of those already waiting.
PNR_TAKE_SLOTS = $(if $(filter $(1),$(PNR_LARGE)),$(PNR_TAKE_LARGE),$(PNR_TAKE_SMALL))
PNR_TAKE_LARGE = echo "pnr-$(1): waiting for the large-run lock and $(PNR_LARGE_SHARE) slots"; \
	  exec 8>$(PNR_LOCKS)/large.lock && flock 8 || exit 1; \
	  for slot in $$(seq 1 $(PNR_LARGE_SHARE)); do \
	    exec {lock}>$(PNR_LOCKS)/slot-$$slot.lock && flock $$lock || exit 1; done; \
	  echo "pnr-$(1): holding slots 1 to $(PNR_LARGE_SHARE) of $(PNR_JOBS)"
PNR_TAKE_SMALL = echo "pnr-$(1): waiting for a slot"; \
	  exec {queue}>$(PNR_LOCKS)/queue.lock && flock $$queue || exit 1; \
	  while :; do \
	    for slot in $$(seq $(PNR_JOBS) -1 1); do \
	      exec {lock}>$(PNR_LOCKS)/slot-$$slot.lock || exit 1; \
	      flock -n $$lock && break 2; \
	      exec {lock}>&-; \
	    done; \
	    sleep 1; \
	  done; \
	  exec {queue}>&-; \
	  echo "pnr-$(1): holding slot $$slot of $(PNR_JOBS)"

# One run of make pnr after the runs of its tiles: its layout, the abstract
# of a tile and the reset check, each recorded in the status of the run.
# Each step is a make of its own, serial and stopping at its first error as
# from the command line, so that the flow does not share the job server.
define PNR_GRAPH
pnr-graph-$(1): $(addprefix pnr-graph-,$(call PNR_TILE_RUNS,$(1)))
	@set -o pipefail; mkdir -p $(PNR_STATUS) $(PNR_LOCKS); \
	  status=$(PNR_STATUS)/$(1).txt; log=$(PNR_STATUS)/$(1).log; \
	  echo "steps $$(strip $$(call PNR_STEPS,$(1)))" > $$$$status; : > $$$$log; \
	  $$(call PNR_TAKE_SLOTS,$(1)); \
	  for step in $$(call PNR_STEPS,$(1)); do \
	    case $$$$step in layout) target=pnr-$(1);; *) target=pnr-$$$$step-$(1);; esac; \
	    if $$(PNR_SUBMAKE) --no-print-directory -j1 -S $$$$target 2>&1 \
	        | sed -u '/warning: -j1 forced in submake/d' | tee -a $$$$log; then \
	      echo "$$$$step pass" >> $$$$status; \
	    else \
	      echo "$$$$step fail" >> $$$$status; echo "pnr-$(1): $$$$step failed, log in $$$$log"; exit 1; \
	    fi; \
	  done
endef
$(foreach run,$(PNR_GRAPH_RUNS),$(eval $(call PNR_GRAPH,$(run))))

# Tabulate runs that are already laid out
PNR_SUMMARY_RUNS ?= $(PNR_GRAPH_RUNS)
pnr-summary:
	@python3 syn/pnr/summary.py $(PNR_BUILD) $(PNR_SUMMARY_RUNS)

# Simulate every routed netlist of make pnr out of reset, carry on past a
# failure
pnr-reset:
	@$(MAKE) --no-print-directory -k $(addprefix pnr-reset-,$(filter $(PNR_GRAPH_RUNS),$(PNR_RESET_RUNS)))

# Environment of the flow for one run: name
define PNR_ENV
params="$$$$($$(PNR_PARAMS_$(1)))" || exit 1; \
	  echo "pnr-$(1): parameters: $$$${params:-none}"; \
	  export PNR_ROOT=$(CURDIR) PNR_RUN=$(1) PNR_TOP=$$(PNR_TOP_$(1)) PNR_LANES=$$(RUN_LANES_$(1)); \
	  export PNR_PARAMS="$$$$params" PNR_BLACKBOXES="$$(call PNR_TILE_MODULES,$(1))" TMPDIR=/tmp; \
	  export PNR_TILE=$$(if $$(filter $(1),$$(PNR_TILE_LIST) $$(PNR_BLOCKS)),1,0); \
	  export PNR_DEFINES="$$(strip $$(SYN_TAPS_DEFINE_$$(SYN_TAPS)) $$(SYN_DEFINES))"; \
	  export PNR_ROM_BITS=$$(or $$(PNR_ROM_BITS_$(1)),4096); \
	  export PNR_UTILIZATION=$$(or $$(PNR_UTILIZATION_$(1)),$(PNR_UTILIZATION)) PNR_DENSITY=$(PNR_DENSITY); \
	  export PNR_DONT_BUFFER_PORTS=$$(or $$(PNR_DONT_BUFFER_PORTS_$(1)),0); \
	  $$(if $$(PNR_PRELOAD),export LD_PRELOAD=$$(PNR_PRELOAD); echo "pnr-$(1): flow with $$(PNR_PRELOAD)";) \
	  export PNR_FILES="$$$$(sed -e '/^\s*$$$$/d' -e 's|^|$(CURDIR)/|' $$(PNR_LIST_$(1)) | tr '\n' ' ') \
	    $$(addprefix $(CURDIR)/,$$(PNR_SRC_$(1)))"; \
	  abstracts=1; \
	  for file in $$(call PNR_TILE_FILE,$(1),.lef) $$(call PNR_TILE_FILE,$(1),_WC.lib) $$(call PNR_TILE_FILE,$(1),_BC.lib); do \
	    [ -f $$$$file ] || abstracts=0; done; \
	  if [ $$$$abstracts = 1 ]; then \
	    export PNR_MACRO_LEFS="$$(call PNR_TILE_FILE,$(1),.lef)"; \
	    export PNR_MACRO_LIBS_WC="$$(call PNR_TILE_FILE,$(1),_WC.lib)" PNR_MACRO_LIBS_BC="$$(call PNR_TILE_FILE,$(1),_BC.lib)"; \
	  fi
endef

# layout of one run: name
define PNR_RUN
RUN_LANES_$(1) = $$(or $$(PNR_LANES_$(1)),$$(PNR_LANES))
pnr-$(1): syn-check
	@if [ "$(PNR_RESUME)" = 1 ]; then echo "pnr-$(1): resuming after the last finished step"; \
	  else rm -rf $(PNR_BUILD)/$(1); fi; mkdir -p $(PNR_BUILD)/$(1)
	@echo "pnr-$(1): $$(PNR_TOP_$(1)) at $$(RUN_LANES_$(1)) lanes, $$(SYN_TAPS) tap table, commit $$$$(git rev-parse --short HEAD)$$$$(git diff --quiet HEAD -- rtl || echo ' with local RTL changes')" \
	  | tee $(PNR_BUILD)/$(1)/config.txt
	@echo "pnr-$(1): $$(call PNR_RUN_CORES,$(1)) cores, memory limit $$(call PNR_RUN_MEMORY,$(1)) MB, time limit $(PNR_TIMEOUT) s" \
	  | tee -a $(PNR_BUILD)/$(1)/config.txt
	@for file in $$(call PNR_TILE_FILE,$(1),.lef) $$(call PNR_TILE_FILE,$(1),_WC.lib) $$(call PNR_TILE_FILE,$(1),_BC.lib); do \
	  [ -f $$$$file ] || { echo "pnr-$(1): no tile abstract $$$$file, run make pnr-abstract-<tile>"; exit 1; }; done
	@$(call PNR_ENV,$(1)); \
	  echo "pnr-$(1): tiles as black boxes: $$(or $$(call PNR_TILE_MODULES,$(1)),none)"; \
	  echo "pnr-$(1): flow log in $(PNR_BUILD)/$(1)/flow.log"; \
	  start=$$$$(date +%s); \
	  if ! python3 syn/watch.py --limit-s $(PNR_TIMEOUT) --limit-mb $$(call PNR_RUN_MEMORY,$(1)) --period-s 60 \
	      --log $(PNR_BUILD)/$(1)/flow.log --samples $(PNR_BUILD)/$(1)/memory.txt -- \
	      $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile NUM_CORES=$$(call PNR_RUN_CORES,$(1)) \
	      DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(abspath $(PNR_BUILD)/$(1)) $(PNR_STAGE) \
	      > $(PNR_BUILD)/$(1)/watch.log; then \
	    tail -30 $(PNR_BUILD)/$(1)/flow.log; cat $(PNR_BUILD)/$(1)/watch.log; \
	    echo "pnr-$(1): layout failed or stopped after $$$$(( $$$$(date +%s) - start )) s"; \
	    exit 1; \
	  fi; \
	  sed 's/^watch/pnr-$(1)/' $(PNR_BUILD)/$(1)/watch.log; \
	  echo "pnr-$(1): layout took $$$$(( $$$$(date +%s) - start )) s"
	@if [ "$(PNR_STAGE)" != finish ]; then echo "pnr-$(1): stopped after $(PNR_STAGE), not checked"; else \
	  $(MAKE) --no-print-directory pnr-check-$(1) && python3 syn/pnr/summary.py $(PNR_BUILD) $(1); fi

# Synthesize a run with the flow alone, to count its cells before a layout.
# The layout can then go on from here with PNR_RESUME=1. The netlist of a
# run with black boxes is read back only once the abstracts of its tiles
# exist, since the reader needs their LEF views.
pnr-synth-$(1): syn-check
	@rm -rf $(PNR_BUILD)/$(1) && mkdir -p $(PNR_BUILD)/$(1)
	@echo "pnr-$(1): synthesizing $$(PNR_TOP_$(1)) at $$(RUN_LANES_$(1)) lanes, black boxes: $$(or $$(call PNR_TILE_MODULES,$(1)),none)"
	@$(call PNR_ENV,$(1)); \
	  target=synth; \
	  if [ $$$$abstracts = 0 ]; then \
	    echo "pnr-$(1): tile abstracts missing, stopping at the Yosys netlist"; \
	    target=$(abspath $(PNR_BUILD)/$(1))/results/asap7/$(1)/base/1_2_yosys.v; \
	  fi; \
	  python3 syn/watch.py --limit-s $(PNR_TIMEOUT) --limit-mb $(PNR_MEMORY) --period-s 10 \
	    --log $(PNR_BUILD)/$(1)/flow.log --samples $(PNR_BUILD)/$(1)/memory.txt -- \
	    $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(abspath $(PNR_BUILD)/$(1)) $$$$target \
	    > $(PNR_BUILD)/$(1)/watch.log \
	  || { tail -30 $(PNR_BUILD)/$(1)/flow.log; echo "pnr-$(1): synthesis failed"; exit 1; }
	@set -o pipefail; python3 syn/summary.py cells $(1) $(PNR_BUILD)/$(1) | sed 's/^syn-/pnr-/'

# Write the LEF and Liberty abstracts of a routed tile for its parent
pnr-abstract-$(1):
	@echo "pnr-$(1): writing the abstract of $$(PNR_TOP_$(1))"
	@$(call PNR_ENV,$(1)); \
	  cd $(PNR_BUILD)/$(1) && \
	  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	  WORK_HOME=$(abspath $(PNR_BUILD)/$(1)) do-generate_abstract > $(abspath $(PNR_BUILD)/$(1))/abstract.log 2>&1 \
	  || { tail -20 $(PNR_BUILD)/$(1)/abstract.log; echo "pnr-$(1): abstract failed"; exit 1; }
	@set -o pipefail; ls $(PNR_BUILD)/$(1)/results/asap7/$(1)/base/$$(PNR_TOP_$(1)).lef \
	  $(PNR_BUILD)/$(1)/results/asap7/$(1)/base/$$(PNR_TOP_$(1))_WC.lib \
	  $(PNR_BUILD)/$(1)/results/asap7/$(1)/base/$$(PNR_TOP_$(1))_BC.lib | sed 's/^/pnr-$(1): wrote /'

# Time the routed design at both corners and count unrouted nets. The
# check and the abstract take the environment of the run, so that the tiles
# of a parent are timed with their Liberty models.
pnr-check-$(1):
	@echo "pnr-$(1): checking the routed design at both corners"
	@$(call PNR_ENV,$(1)); \
	  cd $(PNR_BUILD)/$(1) && \
	  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	  WORK_HOME=$(abspath $(PNR_BUILD)/$(1)) \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr/check.tcl RUN_LOG_NAME_STEM=6_check run > $(abspath $(PNR_BUILD)/$(1))/check.log 2>&1 \
	  || { tail -20 $(PNR_BUILD)/$(1)/check.log; echo "pnr-$(1): check failed"; exit 1; }

endef

# reset simulation of one run: name
define PNR_RESET
pnr-reset-$(1):
	@python3 syn/pnr/reset_sim.py --run $(1) --top $$(PNR_TOP_$(1)) \
	  --netlist $(PNR_BUILD)/$(1)/results/asap7/$(1)/base/6_final.v \
	  --cells $(FLOW_HOME)/platforms/asap7/verilog/stdcell --out $(PNR_BUILD)/$(1)/reset \
	  --control $(PNR_CONTROL_$(1)) --tiles $(call PNR_TILE_NETLISTS,$(1))
endef

$(foreach run,$(PNR_RUNS),$(eval $(call PNR_RUN,$(run))))
$(foreach run,$(PNR_RESET_RUNS),$(eval $(call PNR_RESET,$(run))))

# Netlist of a run that the smoke test and the tile check read: the routed
# one (6_final) or the Yosys netlist that pnr-synth-<run> leaves (1_2_yosys)
PNR_NETLIST ?= 6_final
PNR_NETLIST_FILE = $(PNR_BUILD)/$(1)/results/asap7/$(1)/base/$(PNR_NETLIST).v

# Compare the flop models for Verilator with the vendor models in Icarus
.PHONY: pnr-seq-check
pnr-seq-check:
	@python3 dv/netlist/seq_check.py --cells $(FLOW_HOME)/platforms/asap7/verilog/stdcell --out $(PNR_BUILD)/seq-check

# Compare a tile's netlist with its RTL on random inputs. Verilator runs the
# sequential cells from dv/netlist/seq_models.py and Icarus Verilog
# (PNR_EQUIV_SIM=iverilog) the vendor models. PNR_EQUIV_FLOPS=vendor runs the
# vendor models under Verilator, whose flops then race.
PNR_EQUIV_SIM ?= verilator
PNR_EQUIV_FLOPS ?= $(if $(filter iverilog,$(PNR_EQUIV_SIM)),vendor,model)
PNR_EQUIV_CYCLES ?= 20000
.PHONY: $(addprefix pnr-equiv-,$(PNR_RUNS))
define PNR_EQUIV
pnr-equiv-$(1):
	@params="$$$$($$(PNR_PARAMS_$(1)))" || exit 1; \
	  python3 dv/netlist/tile_equiv.py --run $(1) --top $$(PNR_TOP_$(1)) --netlist $$(call PNR_NETLIST_FILE,$(1)) \
	  --rtl $$$$(sed -e '/^\s*$$$$/d' $$(PNR_LIST_$(1))) $$(PNR_SRC_$(1)) --include rtl/include \
	  --define ZR_CFG_LANES=$$(RUN_LANES_$(1)) $$(patsubst -D%,%,$$(SYN_TAPS_DEFINE_$$(SYN_TAPS)) $$(SYN_DEFINES)) \
	  --params "$$$$params" --cells $(FLOW_HOME)/platforms/asap7/verilog/stdcell --sim $(PNR_EQUIV_SIM) \
	  --flops $(PNR_EQUIV_FLOPS) --cycles $(PNR_EQUIV_CYCLES) \
	  --out $(PNR_BUILD)/$(1)/equiv-$(PNR_NETLIST)-$(PNR_EQUIV_SIM)-$(PNR_EQUIV_FLOPS)
endef
$(foreach run,$(PNR_RUNS),$(eval $(call PNR_EQUIV,$(run))))

# Top-level bench at 4 lanes with the netlists of these runs in place of
# their RTL modules. A run enters only where its module takes no parameters
# from its parent and was laid out at the lane count of the bench.
PNR_SMOKE_LANES := 4
PNR_SMOKE_RUNS ?= dmap err-amp foe-nco foe-derot
PNR_SMOKE_DIR := $(PNR_BUILD)/smoke
PNR_SMOKE_BIN := $(PNR_SMOKE_DIR)/Vzr_tb_top
PNR_SMOKE_RUN = cd $(CURDIR) && $(PNR_SMOKE_BIN) +model_lib=$(TB_MODEL) +chan_lib=$(TB_CHAN)

.PHONY: pnr-smoke pnr-smoke-build
pnr-smoke-build: $(BUILD)/tb/zr_regs.svh
	@rm -rf $(PNR_SMOKE_DIR) && mkdir -p $(PNR_SMOKE_DIR)
	@echo "pnr-smoke: $(PNR_NETLIST) netlists of $(PNR_SMOKE_RUNS)"
	@set -o pipefail; python3 dv/netlist/netlist_files.py --list dv/tb/zr_tb.f --out $(PNR_SMOKE_DIR)/zr_tb_netlist.f \
	  --cells $(FLOW_HOME)/platforms/asap7/verilog/stdcell \
	  --netlist $(foreach run,$(PNR_SMOKE_RUNS),$(PNR_TOP_$(run))=$(call PNR_NETLIST_FILE,$(run))) \
	  | sed 's/^netlist/pnr-smoke/'
	@echo "pnr-smoke: building the $(PNR_SMOKE_LANES) lane testbench with the netlists"
	@$(VERILATOR) $(filter-out $(COV_VFLAGS),$(TB_VFLAGS)) $(TB_OPT0) -Wno-SPECIFYIGN -DZR_CFG_LANES=$(PNR_SMOKE_LANES) \
	  --Mdir $(PNR_SMOKE_DIR) -o Vzr_tb_top -f $(PNR_SMOKE_DIR)/zr_tb_netlist.f dv/tb/zr_tb_dpi.cpp \
	  > $(PNR_SMOKE_DIR)/build.log 2>&1 \
	  || { tail -40 $(PNR_SMOKE_DIR)/build.log; echo "TEST FAIL: netlist testbench build failed"; exit 1; }

# Run the smoke test and the noise lockstep test on the netlist bench
pnr-smoke: pnr-smoke-build tb-lib-model
	@echo "pnr-smoke: smoke test"
	@$(PNR_SMOKE_RUN) +test=smoke +seed=1 +cycles=3000 +watchdog=20000 \
	  $(call TB_VERDICT,$(PNR_SMOKE_DIR)/smoke.log)
	@echo "pnr-smoke: lockstep against the model on noise"
	@$(PNR_SMOKE_RUN) +lockstep +test=lock-noise +seed=11 +cycles=3000 +watchdog=20000 \
	  $(call TB_VERDICT,$(PNR_SMOKE_DIR)/lock-noise.log)
