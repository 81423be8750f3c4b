# Top-level front-end correction tests
#
# This fragment is read before mk/tb.mk, so the prerequisites name the
# 8-lane bench and the libraries directly.

FE_TB8 := $(BUILD)/tb/l8/Vzr_tb_top

TESTS += top-fe-iq top-fe-skew-p top-fe-skew-m top-fe-gain top-fe-mixed

test-top-fe-iq: $(FE_TB8) tb-lib-model tb-lib-chan
	@$(TB_LOCK) +test=fe-iq +seed=31 +source=chan +chan=fe-iq +cycles=20000 +watchdog=60000

test-top-fe-skew-p: $(FE_TB8) tb-lib-model tb-lib-chan
	@$(TB_LOCK) +test=fe-skew-p +seed=32 +source=chan +chan=fe-skew-p +cycles=12000 +watchdog=60000

test-top-fe-skew-m: $(FE_TB8) tb-lib-model tb-lib-chan
	@$(TB_LOCK) +test=fe-skew-m +seed=33 +source=chan +chan=fe-skew-m +cycles=12000 +watchdog=60000

test-top-fe-gain: $(FE_TB8) tb-lib-model
	@$(TB_LOCK) +test=fe-gain +seed=34 +source=noise +noise_amp=100 +watchdog=20000

test-top-fe-mixed: $(FE_TB8) tb-lib-model
	@$(TB_LOCK) +test=fe-mixed +seed=35 +source=noise +watchdog=60000

# Sample-domain commits of the other settings, at the beat edges, back to
# back and together with symbol-domain settings
TESTS += top-fe-mixed-skew top-fe-mixed-gs top-fe-mixed-tr top-fe-mixed-edge
TESTS += top-fe-mixed-close top-fe-mixed-sym

test-top-fe-mixed-%: $(FE_TB8) tb-lib-model
	@$(TB_LOCK) +test=fe-mixed +fe_mix=$* +seed=35 +source=noise +noise_amp=60 +watchdog=120000

# The same cases on the reference model alone, at 4, 8 and 52 lanes
TESTS += fe-mixed-model

test-fe-mixed-model: $(BUILD)/model/libzr_model.so
	@mkdir -p $(BUILD)/fe_mixed
	@echo "fe-mixed-model: building the model check"
	@gcc -O2 -std=c99 -Wall -Wextra -Wno-unused-parameter -I dv/model -I $(BUILD)/model -I sw \
	  -o $(BUILD)/fe_mixed/tb_fe_mixed_model dv/unit/model/tb_fe_mixed_model.c \
	  $(abspath $(BUILD)/model/libzr_model.so) -Wl,-rpath,$(abspath $(BUILD)/model) -lm
	@$(BUILD)/fe_mixed/tb_fe_mixed_model 4 8 52
