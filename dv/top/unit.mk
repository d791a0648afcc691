# -----------------------------------------------------------------------------
# unit.mk
# Top-level harness: control tests and end-to-end encoding
# -----------------------------------------------------------------------------
# Builds sit side by side, because a Verilator build also searches its parent
# folder for objects and would pick up a neighbour's
TOP_TB_BUILD := $(BUILD)/top
TOP_TB_CPP   := dv/top/pav_top_main.cpp dv/top/pav_top_harness.cpp dv/top/pav_top_tests.cpp \
                dv/top/pav_top_frames.cpp dv/top/pav_top_races.cpp dv/top/pav_top_known.cpp \
                dv/common/pav_axi_mem.cpp dv/common/pav_apb_driver.cpp
TOP_TB_FLAGS := $(filter-out --binary,$(VFLAGS_TB)) --cc --exe --build --top-module pav_top \
                -CFLAGS -I$(CURDIR)/dv/common -CFLAGS -I$(CURDIR)/dv/top
TOP_TB_RTL   := -f $(RTL)/pav_sram_models.f -f $(RTL)/pav_top.f -f $(RTL)/pav_chk.f \
                dv/top/pav_top_monitor.sv
TOP_TB_RUN   := +verilator+rand+reset+2 --known-failures $(CURDIR)/dv/top/known_failures.tsv
TOP_TB_AXI64 := -GMAX_WIDTH=1280 -GAXI_DATA_WIDTH=64 -CFLAGS -DPAV_MAX_WIDTH=1280 \
                -CFLAGS -DPAV_AXI_DATA_WIDTH=64
TOP_MODEL    := -CFLAGS -I$(CURDIR)/dv/model dv/top/pav_top_model.cpp \
                $(filter-out dv/model/test_% dv/model/pav_model_cli.cpp,$(wildcard dv/model/*.cpp))

.PHONY: test-top test-top-encode

$(TOP_TB_BUILD):
	mkdir -p $@

# Default build twice, then the 64-bit bus build at its width limit
test-top: | $(TOP_TB_BUILD)
	$(VERILATOR) $(TOP_TB_FLAGS) -Mdir $(TOP_TB_BUILD)/default $(TOP_TB_RTL) $(TOP_TB_CPP)
	$(TOP_TB_BUILD)/default/Vpav_top --group control --seed 1 $(TOP_TB_RUN) +verilator+seed+1
	$(TOP_TB_BUILD)/default/Vpav_top --group control --seed 2 $(TOP_TB_RUN) +verilator+seed+2
	$(VERILATOR) $(TOP_TB_FLAGS) $(TOP_TB_AXI64) -Mdir $(TOP_TB_BUILD)/axi64 $(TOP_TB_RTL) $(TOP_TB_CPP)
	$(TOP_TB_BUILD)/axi64/Vpav_top --group control --seed 3 $(TOP_TB_RUN) +verilator+seed+3

# Encoding with the reference model, at the default build and then at the
# 64-bit bus build at its width limit. The sequence code is linked in for the
# short CABAC sequence cases of the group.
test-top-encode: | $(TOP_TB_BUILD)
	$(VERILATOR) $(TOP_TB_FLAGS) -Mdir $(TOP_TB_BUILD)/encode $(TOP_TB_RTL) $(STREAM_SV) $(TOP_TB_CPP) \
	  $(STREAM_CPP) $(TOP_MODEL)
	$(TOP_TB_BUILD)/encode/Vpav_top --group encode --seed 1 $(TOP_TB_RUN) +verilator+seed+1
	$(VERILATOR) $(TOP_TB_FLAGS) $(TOP_TB_AXI64) -Mdir $(TOP_TB_BUILD)/encode_axi64 $(TOP_TB_RTL) \
	  $(STREAM_SV) $(TOP_TB_CPP) $(STREAM_CPP) $(TOP_MODEL)
	$(TOP_TB_BUILD)/encode_axi64/Vpav_top --group encode --seed 3 $(TOP_TB_RUN) +verilator+seed+3

include dv/top/streams.mk
