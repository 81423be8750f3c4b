# Reference model library and its self-test

MODEL_DIR := $(BUILD)/model
MODEL_SRC := $(sort $(wildcard dv/model/*.c))
MODEL_HDR := $(wildcard dv/model/*.h)
MODEL_VH := rtl/include/zr_params.vh rtl/include/zr_cfg.vh
MODEL_LIB := $(MODEL_DIR)/libzr_model.so
MODEL_CFLAGS := -O2 -fPIC -std=c99 -Wall -Wextra -Wno-unused-parameter -I dv/model -I $(MODEL_DIR)

# Turn the localparams into C macros. A parameter that depends on the lane
# count becomes a function-like macro NAME_L(lanes), because the model picks
# its lane count at run time.
define MODEL_GEN_PY
import re, sys
out, srcs = sys.argv[1], sys.argv[2:]
text = ""
for src in srcs:
    text += re.sub(r"//[^\n]*", "", open(src).read())
lines = ["/* Generated from " + ", ".join(s.split("/")[-1] for s in srcs) + " */",
         "#ifndef ZR_PARAMS_GEN_H", "#define ZR_PARAMS_GEN_H", ""]
lane_dep = set()
for name, expr in re.findall(r"localparam\s+integer\s+(\w+)\s*=\s*([^;]+);", text):
    expr = " ".join(expr.split()).replace("`ZR_CFG_LANES", "(lanes)")
    deps = [w for w in re.findall(r"\b[A-Z_][A-Z0-9_]*\b", expr) if w in lane_dep]
    for dep in deps:
        expr = re.sub(r"\b%s\b" % dep, dep + "_L(lanes)", expr)
    if "(lanes)" in expr:
        lane_dep.add(name)
        lines.append("#define %s_L(lanes) (%s)" % (name, expr))
    else:
        lines += ["#ifndef " + name, "#define %s (%s)" % (name, expr), "#endif"]
lines += ["", "#endif", ""]
open(out, "w").write("\n".join(lines))
print("model: wrote " + out)
endef
export MODEL_GEN_PY

# Build the header and the library once under the lock that the mutant runs
# take to copy them, and rename each into place when it is complete
$(MODEL_DIR)/zr_params_gen.h: $(MODEL_VH) mk/model.mk
	@mkdir -p $(MODEL_DIR) $(BUILD)/tb
	@$(call ONCE,$(BUILD)/tb/model.lock); python3 -c "$$MODEL_GEN_PY" $@.new $(MODEL_VH) >/dev/null \
	  && mv -f $@.new $@ && echo "model: wrote $@"

$(MODEL_LIB): $(MODEL_SRC) $(MODEL_HDR) $(MODEL_DIR)/zr_params_gen.h
	@mkdir -p $(BUILD)/tb
	@$(call ONCE,$(BUILD)/tb/model.lock); echo "model: building $@"; \
	  gcc $(MODEL_CFLAGS) -shared -o $@.new $(MODEL_SRC) -lm && mv -f $@.new $@

.PHONY: model test-model-selftest
model: $(MODEL_LIB)

TESTS += model-selftest
test-model-selftest: $(MODEL_LIB)
	@python3 dv/model/zr_model.py --selftest --lib $(MODEL_LIB) --lanes 4 8 --regs doc/registers.rst \
	  --taps rtl/include/zr_taps_test.vh
