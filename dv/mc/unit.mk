# -----------------------------------------------------------------------------
# unit.mk
# Motion compensation testbench against the model kernels at both search ranges
# -----------------------------------------------------------------------------
MC_BUILD := $(BUILD)/mc
MC_FLAGS := $(VFLAGS_TB) --top-module pav_mc_tb -CFLAGS -I$(CURDIR)/dv/model
MC_FILES := -f $(RTL)/pav_common.f -f $(RTL)/pav_mc.f dv/mc/pav_mc_tb.sv dv/mc/pav_mc_dpi.cpp \
            dv/model/pav_inter.cpp

.PHONY: test-mc
test-mc:
	@mkdir -p $(MC_BUILD)
	$(VERILATOR) $(MC_FLAGS) -GSEARCH_RANGE_X=64 -Mdir $(MC_BUILD)/r64 $(MC_FILES)
	$(MC_BUILD)/r64/Vpav_mc_tb +verilator+rand+reset+2 +verilator+seed+1
	$(MC_BUILD)/r64/Vpav_mc_tb +verilator+rand+reset+2 +verilator+seed+5
	$(VERILATOR) $(MC_FLAGS) -GSEARCH_RANGE_X=32 -Mdir $(MC_BUILD)/r32 $(MC_FILES)
	$(MC_BUILD)/r32/Vpav_mc_tb +verilator+rand+reset+2 +verilator+seed+3
