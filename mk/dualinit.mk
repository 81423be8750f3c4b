# Miter of product and mutant for row 109, the reset value of the slot flags
# of zr_dual_track, in zr_tr_dual and zr_fe_dual

.PHONY: test-mutant-miter-109
test-mutant-miter-109:
	@command -v sby >/dev/null || { echo "mutant-miter-109: sby not found"; echo "TEST FAIL: mutant-miter-109"; exit 1; }
	@bash dv/mutants/miter.sh 109 dual_vld.sby tr_open fe_open tr fe_l0 fe_l1 fe_l2 fe_l3
