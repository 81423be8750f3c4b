# Top-level monitor tests, in lockstep and scored on the FEC port

MON_TX_DIR = $(TB_DIR)/mon
MON_TX_COUNT := 300000

# Write the transmitted symbols of a channel for the outcome checker, once
# for all the rows that read them
$(BUILD)/tb/mon/%.tx: dv/tests/cases/channels.txt dv/py/tx_symbols.py mk/mon_tb.mk | tb-lib-chan
	@mkdir -p $(@D)
	@$(call ONCE,$@.lock); python3 dv/py/tx_symbols.py --lib $(BUILD)/chan/libzr_chan.so \
	  --set dv/tests/cases/channels.txt --chan $* --count $(MON_TX_COUNT) --out $@

MON_LOCK = $(TB_RUN) +lockstep +source=chan

# tb.mk is read after this file, so name its targets here in full
MON_DEPS := $(BUILD)/tb/l8/Vzr_tb_top tb-lib-model tb-lib-chan

TESTS += top-lock-sing top-lock-sing-cd top-lock-los-long top-lock-los-short
TESTS += top-lock-reinit-pre top-lock-reinit-reacq top-lock-llr top-apb-mon

test-top-lock-sing: $(MON_DEPS) $(BUILD)/tb/mon/sing.tx
	@$(MON_LOCK) +test=lock-sing +chan=sing +tx_file=$(MON_TX_DIR)/sing.tx +cycles=6000 \
	  +watchdog=40000

test-top-lock-sing-cd: $(MON_DEPS) $(BUILD)/tb/mon/sing-cd.tx
	@$(MON_LOCK) +test=lock-sing-cd +chan=sing-cd +tx_file=$(MON_TX_DIR)/sing-cd.tx +cycles=4000 \
	  +watchdog=40000

test-top-lock-los-long: $(MON_DEPS) $(BUILD)/tb/mon/conv.tx
	@$(MON_LOCK) +test=lock-los-long +chan=conv +tx_file=$(MON_TX_DIR)/conv.tx +cycles=8000 \
	  +watchdog=40000

test-top-lock-los-short: $(MON_DEPS) $(BUILD)/tb/mon/conv.tx
	@$(MON_LOCK) +test=lock-los-short +chan=conv +tx_file=$(MON_TX_DIR)/conv.tx +cycles=6000 \
	  +watchdog=40000

test-top-lock-reinit-pre: $(MON_DEPS) $(BUILD)/tb/mon/sing.tx
	@$(MON_LOCK) +test=lock-reinit-pre +chan=sing +tx_file=$(MON_TX_DIR)/sing.tx +cycles=2000 \
	  +watchdog=40000

test-top-lock-reinit-reacq: $(MON_DEPS) $(BUILD)/tb/mon/sing.tx
	@$(MON_LOCK) +test=lock-reinit-reacq +chan=sing +tx_file=$(MON_TX_DIR)/sing.tx +cycles=2000 \
	  +watchdog=40000

test-top-lock-llr: $(MON_DEPS) $(BUILD)/tb/mon/awgn-18.tx $(BUILD)/tb/mon/awgn-12.tx
	@$(MON_LOCK) +test=lock-llr +chan=awgn-18 +tx_file=$(MON_TX_DIR)/awgn-18.tx +chan2=awgn-12 \
	  +tx_file2=$(MON_TX_DIR)/awgn-12.tx +cycles=6000 +watchdog=60000

test-top-apb-mon: $(MON_DEPS)
	@$(MON_LOCK) +test=apb-mon +seed=31 +chan=sing +watchdog=40000
