# Top-level scenarios for the cover points of the test plan

# tb.mk is read after this file, so name its targets here in full
COVER_DEPS := $(BUILD)/tb/l8/Vzr_tb_top tb-lib-model tb-lib-chan
COVER_RUN = cd $(CURDIR) && $(BUILD)/tb/l8/Vzr_tb_top +model_lib=$(BUILD)/model/libzr_model.so \
	+chan_lib=$(BUILD)/chan/libzr_chan.so $(COV_RUN) +lockstep

TESTS += top-cover-m top-cover-apb top-cover-apb-l4

# m through every change between 1, 2, 4 and 8 on the converged receiver
test-top-cover-m: $(COVER_DEPS)
	@$(COVER_RUN) +test=cover-m +source=chan +chan=conv +watchdog=40000

# Refusals, the cancel window, a wait state and a commit of each setting class
test-top-cover-apb: $(COVER_DEPS)
	@$(COVER_RUN) +test=cover-apb +seed=41 +cycles=200 +watchdog=20000

# The same at 4 lanes, the only build in which MSEL can be out of range
test-top-cover-apb-l4: $(BUILD)/tb/l4/Vzr_tb_top tb-lib-model
	@cd $(CURDIR) && $< +model_lib=$(BUILD)/model/libzr_model.so $(COV_RUN) +lockstep \
	  +test=cover-apb +seed=42 +cycles=200 +watchdog=20000
