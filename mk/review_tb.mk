# Top-level lockstep tests of the third design review
#
# This fragment is read before mk/tb.mk, so the prerequisites name the
# 8-lane bench and the libraries directly.

REVIEW_DEPS := $(BUILD)/tb/l8/Vzr_tb_top tb-lib-model tb-lib-chan

TESTS += top-review-sing-pre top-review-sing-reacq top-review-gain top-review-ladder
TESTS += top-review-slip

# A scout run finds the singularity request, then one pass from reset per
# offset of the restart beat, from 15 cycles before the request to 20 after
test-top-review-sing-pre: $(REVIEW_DEPS)
	@$(TB_LOCK) +test=review-sing +sing_kinds=pre +source=chan +chan=sing +watchdog=400000

test-top-review-sing-reacq: $(REVIEW_DEPS)
	@$(TB_LOCK) +test=review-sing +sing_kinds=reacq +source=chan +chan=sing +watchdog=400000

test-top-review-gain: $(REVIEW_DEPS)
	@$(TB_LOCK) +test=review-gain +source=chan +chan=conv +watchdog=40000

test-top-review-ladder: $(REVIEW_DEPS)
	@$(TB_LOCK) +test=review-ladder +source=chan +chan=conv +watchdog=40000

# The slip channel of top-lock-slip
test-top-review-slip: $(REVIEW_DEPS)
	@$(TB_LOCK) +test=review-slip +source=chan +chan=conv +chan_over=linewidth_hz=4e6 +watchdog=400000
