# Compiler cache of the Verilator builds and the C models

# Share one cache between the benches of a run and the tree copies of the
# mutant rows. Paths inside the tree are hashed relative to its root, so a
# copy hits the entries that the original tree wrote.
ifneq ($(shell command -v ccache 2>/dev/null),)
CCACHE := ccache
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_NOHASHDIR := 1

# Verilator compiles every file of a large model with a precompiled header,
# which ccache only caches when it may ignore the macros and times in it
export CCACHE_SLOPPINESS := pch_defines,time_macros
endif
