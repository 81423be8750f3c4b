# Mutant runs: deliberate test bugs applied to a copy of the tree

MUTANT_TABLE := dv/mutants/mutants.txt
MUTANT_IDS := $(shell sed -n 's/^\([0-9][0-9]*\)\t.*/\1/p' $(MUTANT_TABLE))

# Rows in the regression, those of units whose own tests pass and whose
# drawn text still occurs exactly once in its file
MUTANT_CI := 02 03 04 05 06 08 11 12 15 19 20 21 22 23 24 25 26 27 28 29 30

# Rows of the second draw, the cheapest up to about 8 minutes of one core.
# Rows 36, 37, 39 and 49 run only in make mutants-all.
MUTANT_CI += 31 32 33 34 35 38 40 41 43 44 45 46 47 48 50

# Killed rows of the third draw, each with the test that killed it
MUTANT_CI += 51 52 53 56 58 59 60

# Killed rows of draws 4 to 7. Rows 77, 80 and 82 to 84 repeat the fault
# and test of rows 45, 53, 59, 56 and 60, so they run only in mutants-all.
MUTANT_CI += 61 62 63 64 65 66 67 68 70 71 72 73 74 75 76 78 79 81

# Killed rows of draws 8 to 12, drawn for the units changed in this release
MUTANT_CI += 87 88 89 90 91 92 93 95 96 97 98 99 100 101 102 103

# Row 85 with fe-gain-l4, and the killed rows of draws 13 to 15 over the
# shared include files, the zr_fe dual-path slot files and the modules split
# out since the first draw. Rows 118 to 120 repeat rows 23, 48 and 46.
MUTANT_CI += 85 104 107 108 110 111 112 113 116 117 121 122

# Row 94 with err-reset-l4, whose noise in reset reaches the amplitude loop
MUTANT_CI += 94

# Row 86 with fe-gs-x, which shows the x that its read past the array gives
MUTANT_CI += 86

TESTS += mutant-rows $(addprefix mutant-,$(MUTANT_CI))

# Equivalence proofs with eqy, as row:lanes:modules that hold the line, with
# lane counts such as 4+8 proved in turn. A module given as
# module/pattern+pattern is flattened, with the nets that match a pattern
# left unmatched, and one ending in =join is proved a net at a time instead
# of a bit at a time. The proofs take minutes of eqy each, so they stay out
# of make test.
MUTANT_EQY := 105:4:zr_tr_farrow_pair,zr_tr_dual_slot 106:4:zr_fe_dc,zr_fe_gs
MUTANT_EQY += 114:4:zr_foe_est_smp
MUTANT_EQY += 69:4+8:zr_dmap/in_data+.value+.wide+.magnitude+_round+_shift+llr_bus+hard_bus=join
MUTANT_EQY_IDS := $(foreach proof,$(MUTANT_EQY),$(firstword $(subst :, ,$(proof))))
mutant_comma := ,
mutant_eqy_args = $(subst $(mutant_comma), ,$(wordlist 2,3,$(subst :, ,$(filter $(1):%,$(MUTANT_EQY)))))

.PHONY: $(addprefix test-mutant-eqy-,$(MUTANT_EQY_IDS))
$(addprefix test-mutant-eqy-,$(MUTANT_EQY_IDS)): test-mutant-eqy-%:
	@bash dv/mutants/prove.sh $* $(call mutant_eqy_args,$*)

# Row 115 moves values between the sum and carry nodes of the compressor
# trees of zr_mimo_dot, so it is proved by lemmas on the trees instead: every
# level keeps the sum of the level below, in the product and in the copy, for
# each accumulator width
.PHONY: test-mutant-sum-115 test-mutant-sum-sound
test-mutant-sum-115:
	@bash dv/mutants/prove_tree_sum.sh 115

# Check the lemmas on a copy whose carry drops its top bit: a group lemma
# must fail with a counterexample
MUTANT_SUM_OLD := assign value = {(a & b) | (a & c) | (b & c), 1'b0};
MUTANT_SUM_NEW := assign value = {1'b0, (a[ACC_W-3:0] & b[ACC_W-3:0]) | (a[ACC_W-3:0] & c[ACC_W-3:0]) | (b[ACC_W-3:0] & c[ACC_W-3:0]), 1'b0};
test-mutant-sum-sound:
	@mkdir -p $(BUILD); TREE_SUM_SIDES=gate TREE_SUM_TABLES=prod bash dv/mutants/prove_tree_sum.sh sound \
	  rtl/mimo/zr_mimo_group.v "$(MUTANT_SUM_OLD)" "$(MUTANT_SUM_NEW)" > $(BUILD)/mutant-sum-sound.out 2>&1; \
	  cat $(BUILD)/mutant-sum-sound.out; \
	  if grep -q "lemma .* (group .*) not proved" $(BUILD)/mutant-sum-sound.out \
	    && grep -q "abc: SATISFIABLE" $(BUILD)/mutant-sum-sound.out; then \
	    echo "TEST PASS: mutant-sum-sound, a carry without its top bit fails a group lemma"; \
	  else echo "TEST FAIL: mutant-sum-sound, the broken carry was not shown to fail"; exit 1; fi

.PHONY: mutants-all mutants-draw test-mutant-rows $(addprefix test-mutant-,$(MUTANT_IDS))

# Fail early when a row of the regression no longer applies or a unit has none
test-mutant-rows:
	@python3 dv/mutants/check.py $(MUTANT_CI)

# One row: passes when its test fails in simulation
$(addprefix test-mutant-,$(MUTANT_IDS)): test-mutant-%:
	@bash dv/mutants/run.sh $*

# Every row, reported one by one
mutants-all:
	@mkdir -p $(BUILD); killed=0; for id in $(MUTANT_IDS); do \
	  if $(MAKE) --no-print-directory test-mutant-$$id > $(BUILD)/mutant-$$id.out 2>&1; then \
	    killed=$$((killed + 1)); echo "mutants: $$id killed"; \
	  else \
	    echo "mutants: $$id not killed: $$(grep -m1 'TEST FAIL' $(BUILD)/mutant-$$id.out)"; fi; \
	done; echo "mutants: $$killed of $(words $(MUTANT_IDS)) killed"

# A new labelled draw, appended to the table:
# make mutants-draw MUTANT_DRAW=3 MUTANT_UNITS="cpr foe" MUTANT_PER_CLASS=5
MUTANT_PER_CLASS ?= 10
mutants-draw:
	@test -n "$(MUTANT_DRAW)" -a -n "$(MUTANT_UNITS)" \
	  || { echo "mutants-draw: give MUTANT_DRAW and MUTANT_UNITS"; exit 1; }
	@python3 dv/mutants/draw.py --draw "$(MUTANT_DRAW)" --units "$(MUTANT_UNITS)" \
	  --per-class $(MUTANT_PER_CLASS)

# Check the harness on row 107, which fe-l4 kills: eqy must find a partition
# that differs, and a proof or an undecided run fails the check
.PHONY: test-mutant-eqy-sound
test-mutant-eqy-sound:
	@mkdir -p $(BUILD); rm -f build/mutants/eqy-107-zr_fe_dc.log; bash dv/mutants/prove.sh 107 4 zr_fe_dc > $(BUILD)/mutant-eqy-sound.out 2>&1; \
	  cat $(BUILD)/mutant-eqy-sound.out; \
	  if grep -q "partitions not equivalent" build/mutants/eqy-107-zr_fe_dc.log; then \
	    echo "TEST PASS: mutant-eqy-sound, row 107 is not equivalent in zr_fe_dc"; \
	  else echo "TEST FAIL: mutant-eqy-sound, row 107 was not shown to differ"; exit 1; fi
