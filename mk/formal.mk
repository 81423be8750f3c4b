# Formal proofs with SymbiYosys

FORMAL_DIR := $(BUILD)/formal
FORMAL_TIMEOUT ?= 900

FORMAL_PROOFS := upd-snap-host upd-snap upd-snap-cover upd-coef-edge upd-coef-full upd-coef-edge-cover \
  upd-coef-full-cover csr-commit csr-commit-l8 csr-cover fec fec-cover
TESTS += $(addprefix formal-,$(FORMAL_PROOFS))

# Sby file and task of each proof
FORMAL_SBY_upd-snap-host := upd_snap.sby host
FORMAL_SBY_upd-snap := upd_snap.sby upd
FORMAL_SBY_upd-snap-cover := upd_snap.sby upd_cover
FORMAL_SBY_upd-coef-edge := upd_coef.sby edge
FORMAL_SBY_upd-coef-full := upd_coef.sby full
FORMAL_SBY_upd-coef-edge-cover := upd_coef.sby edge_cover
FORMAL_SBY_upd-coef-full-cover := upd_coef.sby full_cover
FORMAL_SBY_csr-commit := csr_commit.sby commit
FORMAL_SBY_csr-commit-l8 := csr_commit.sby commit_l8
FORMAL_SBY_csr-cover := csr_commit.sby cover
FORMAL_SBY_fec := fec.sby prove_l4
FORMAL_SBY_fec-cover := fec.sby cover_l4

# Run one proof and accept only a PASS from sby
define FORMAL_RULE
.PHONY: formal-$(1) test-formal-$(1)

formal-$(1):
	@command -v sby >/dev/null || { echo "formal-$(1): sby not found"; exit 1; }
	@mkdir -p $$(FORMAL_DIR)
	@echo "formal-$(1): running $$(FORMAL_SBY_$(1))"
	@cd dv/formal && timeout $$(FORMAL_TIMEOUT) sby -f -d $$(abspath $$(FORMAL_DIR)/$(1)) \
	  $$(FORMAL_SBY_$(1)) 2>&1 | tee $$(abspath $$(FORMAL_DIR)/$(1).log) | grep --line-buffered -E \
	  'engine_0.*(Checking assertions|Trying induction|successful|failed|Status)|summary|DONE'; \
	  grep -q 'DONE (PASS' $$(abspath $$(FORMAL_DIR)/$(1).log) \
	  || { echo "formal-$(1): proof did not pass, see $$(FORMAL_DIR)/$(1).log"; exit 1; }
	@echo "formal-$(1): proved"

test-formal-$(1): formal-$(1)
	@echo "TEST PASS formal-$(1)"
endef

$(foreach proof,$(FORMAL_PROOFS),$(eval $(call FORMAL_RULE,$(proof))))
