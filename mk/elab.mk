# Elaboration checks with Yosys and slang

ELAB_DIR := $(BUILD)/elab

# Tap-table defines. The product table is the default.
ELAB_TAPS_prod :=
ELAB_TAPS_test := -DZR_CFG_TAPS_TEST
ELAB_TAPS_ref := -DZR_CFG_TAPS_REF

# Builds as lanes-table. read_slang needs more than 12 GB at 52 lanes, and
# the test and reference tables at 8 lanes would take the Yosys runs past
# 600 s of processor time, so these builds are elaborated by slang alone.
# slang finds language errors but no latch, loop or driver fault.
ELAB_YOSYS := l8-prod l4-prod l4-test l4-ref
ELAB_SLANG := l8-test l8-ref l52-prod l52-test l52-ref

elab_lanes = $(patsubst l%,%,$(word 1,$(subst -, ,$(1))))
elab_taps = $(ELAB_TAPS_$(word 2,$(subst -, ,$(1))))

.PHONY: $(addprefix elab-yosys-,$(ELAB_YOSYS)) $(addprefix elab-slang-,$(ELAB_SLANG))

# Run the builds one at a time unless make is given -j, because the 8-lane
# run alone takes 5.7 GB
elab: $(addprefix elab-yosys-,$(ELAB_YOSYS)) $(addprefix elab-slang-,$(ELAB_SLANG))

$(addprefix elab-yosys-,$(ELAB_YOSYS)): elab-yosys-%:
	@ELAB_DIR=$(ELAB_DIR) bash mk/elab.sh $* $(call elab_lanes,$*) $(call elab_taps,$*)

$(addprefix elab-slang-,$(ELAB_SLANG)): elab-slang-%:
	@echo "elab-$*: slang at $(call elab_lanes,$*) lanes $(call elab_taps,$*)"
	@slang -q -DZR_CFG_LANES=$(call elab_lanes,$*) $(call elab_taps,$*) -f rtl/zr_top.f --top zr_top

# Every unit but zr_mimo on its own at 52 lanes, in a row of its own. The
# whole 52-lane top does not fit in memory, and neither does zr_mimo alone
# (over 11 GB flat). A loop between units is found by the 4- and 8-lane runs.
ELAB_UNITS_52 := csr fe tr win err upd foe cpr dmap mon

.PHONY: elab-units-52 test-elab-units-52 $(addprefix elab-unit52-,$(ELAB_UNITS_52))
elab-units-52: $(addprefix elab-unit52-,$(ELAB_UNITS_52))

$(addprefix elab-unit52-,$(ELAB_UNITS_52)): elab-unit52-%:
	@ELAB_DIR=$(ELAB_DIR) ELAB_TOP=zr_$* bash mk/elab.sh l52-$* 52

TESTS += elab-units-52
test-elab-units-52:
	@$(MAKE) --no-print-directory elab-units-52 && echo "TEST PASS elab-units-52"

# zr_mimo at 52 lanes with its hierarchy kept, outside make test: 10 minutes
# and 10.3 GB. Each module is checked alone, so a loop through two of its
# modules is left to the 4- and 8-lane runs.
.PHONY: elab-mimo-52
elab-mimo-52:
	@ELAB_DIR=$(ELAB_DIR) ELAB_TOP=zr_mimo ELAB_SLANG_ARGS=--keep-hierarchy bash mk/elab.sh l52-mimo 52
