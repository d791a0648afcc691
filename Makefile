# -----------------------------------------------------------------------------
# Makefile
# Lint, test and elaboration of Purchase-AVC
# -----------------------------------------------------------------------------

VERILATOR ?= verilator
SLANG     ?= slang
BUILD     := build
RTL       := rtl
JOBS      ?= 4

TOP       := pav_top
TOP_LIST  := $(RTL)/pav_top.f
SIM_LISTS := -f $(RTL)/pav_sram_models.f -f $(TOP_LIST) -f $(RTL)/pav_chk.f

# Verilator options of every testbench: random initial state, assertions on,
# and line, branch and cover point coverage. Every run writes a database of
# its own (dv/coverage), so make test and make coverage share each build.
VFLAGS_COV := --coverage-line --coverage-user -CFLAGS -DVL_USER_FINISH \
              dv/coverage/pav_cov_file.cpp
VFLAGS_TB  := --binary --timing --assert --x-assign unique --x-initial unique \
              -Wno-fatal -j 2 $(VFLAGS_COV)

# Compiler cache of the testbench builds. Mutant copies share the cache of the
# tree that made them, and paths under each tree are hashed relative to it, so
# a copy recompiles only the files that its fault changed. The generated code
# uses precompiled headers and is written just before it is compiled, which
# the sloppiness settings allow.
CCACHE ?= $(shell command -v ccache)
export OBJCACHE          := $(CCACHE)
export CCACHE_DIR        ?= $(CURDIR)/$(BUILD)/ccache
export CCACHE_BASEDIR    := $(CURDIR)
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime

# Shipped builds: MAX_WIDTH SEARCH_RANGE_X AXI_DATA_WIDTH
BUILD_default  := 1920 64 128
BUILD_smallest := 352 32 64
BUILD_largest  := 2048 64 128
BUILD_axi64    := 1280 64 64
BUILDS         := default smallest largest axi64

build_params = -GMAX_WIDTH=$(word 1,$(BUILD_$(1))) -GSEARCH_RANGE_X=$(word 2,$(BUILD_$(1))) \
               -GAXI_DATA_WIDTH=$(word 3,$(BUILD_$(1)))

.PHONY: all check lint test elab clean $(addprefix lint-,$(BUILDS))

all: check

check: lint test elab coverage mutants formal

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

# slang runs with every warning on, and any warning fails the build. The
# classes below are off, each for the reason above it.

# Signals left unread on purpose are already checked by Verilator
# (UNUSEDSIGNAL), and the sinks and waivers that mark them are what slang
# would report here.
SLANG_WAIVERS := -Wno-unused-but-set-variable

# A width cast in parameterized code is exact in some builds or instances and
# needed in others (COUNT_W'(read_index) in the FIFO), and a cast that keeps
# the type cannot change a value.
SLANG_WAIVERS += -Wno-useless-cast

# Every case over an enumeration has a default. This class also asks for each
# value by name, while case-enum, which reports a case without a default, stays
# on.
SLANG_WAIVERS += -Wno-case-enum-explicit

# A packed array of bytes or words and a vector of the same width hold the
# same bits in the same order. Width mismatches are still reported.
SLANG_WAIVERS += -Wno-packed-array-conv

# Package constants are shared by all units and by the testbenches, and not
# every build reads every one (pav_pkg waives Verilator UNUSEDPARAM for this).
SLANG_WAIVERS += -Wno-unused-package-parameter

# The SRAM macro models keep the macro's pin list, and their BIST and delay
# pins are not modelled. Only these files are exempt, so unused-port stays on
# for the design.
SLANG_WAIVERS += --suppress-warnings '$(RTL)/lib/sram_models/RM_IHPSG13_*'

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(call build_params,$*) $(SIM_LISTS)
	$(SLANG) --quiet --top $(TOP) $(call build_params,$*) $(SIM_LISTS) -Weverything -Werror \
	  --error-limit 0 $(SLANG_WAIVERS)
	@echo "PASS lint-$*"

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

# Verilator makes only the last folder of its output path
$(shell mkdir -p $(addprefix $(BUILD)/,$(notdir $(wildcard dv/*))))

include $(sort $(wildcard dv/*/unit.mk))

# Tests that run in CI, listed as each one first passes
UNIT_TESTS := test-lib test-model test-model-ffmpeg test-model-ffmpeg-cabac test-model-rate test-axi-mem test-apb-driver test-ctrl test-top test-axi test-ime \
              test-mc test-md test-wcache test-fme test-ec test-ec-cabac test-ec-cabac-bin test-intra test-dbk test-tq test-rc test-top-encode \
              test-top-cases-model test-top-streams test-top-rate test-top-rc-accept test-top-measure

test: $(UNIT_TESTS)
	@echo "PASS test ($(words $(UNIT_TESTS)) targets)"

# -----------------------------------------------------------------------------
# Synthesis-side targets (tool commands live in tools/)
# -----------------------------------------------------------------------------

include tools/tools.mk

# Switching activity and power of the synthesized design
include syn/power.mk

clean:
	rm -rf $(BUILD)
