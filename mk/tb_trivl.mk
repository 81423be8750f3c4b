# Coarse interval commits met by a reacquisition at and after the switch beat

TESTS += top-tr-reacq-ivl
.PHONY: test-top-tr-reacq-ivl
test-top-tr-reacq-ivl: $(TB8) $(LOCK_LIBS)
	@$(TB_LOCK) +test=tr-reacq-ivl +seed=28 +source=chan +chan=ppm-p100 +watchdog=40000
