# Top-level tests of the bound checkers around commits and reacquisitions

TESTS += top-chk-ivl-reacq

# A scout pass finds a strobe to word 0, and a second pass from reset places
# the scmt beat of an interval commit from 200 to 8 cycles on it and a
# reacquisition four beats later
test-top-chk-ivl-reacq: $(TB8) $(LOCK_LIBS)
	@$(TB_LOCK) +test=chk-ivl-reacq +source=chan +chan=conv +watchdog=40000
