# -----------------------------------------------------------------------------
# unit.mk
# Deblocking unit testbench against the model's deblocked picture
# -----------------------------------------------------------------------------
DBK_BUILD := $(BUILD)/dbk

# Loops of up to four passes are unrolled. With the default of 64, the checks
# of the testbench unrolled into 7 MB of C++ against 2 MB.
DBK_FLAGS := $(VFLAGS_TB) --top-module pav_dbk_tb -CFLAGS -I$(CURDIR)/dv/model \
             -CFLAGS -I$(CURDIR)/dv/common --unroll-count 4
DBK_FILES := -f $(RTL)/pav_common.f -f $(RTL)/pav_sram_models.f -f $(RTL)/pav_dbk.f \
             -f $(RTL)/pav_axi.f $(RTL)/axi/pav_axi_chk.sv -f dv/common/pav_axi_mem_bfm.f \
             dv/dbk/pav_dbk_tb.sv dv/dbk/pav_dbk_dpi.cpp dv/model/pav_deblock.cpp \
             dv/model/pav_transform.cpp
DBK_RUN   := +verilator+rand+reset+2

# Write acceptor at both widths, then the AXI engine and memory model at 64 bits
.PHONY: test-dbk
test-dbk:
	$(VERILATOR) $(DBK_FLAGS) -GDATA_W=128 -Mdir $(DBK_BUILD)/w128 $(DBK_FILES)
	$(DBK_BUILD)/w128/Vpav_dbk_tb $(DBK_RUN) +verilator+seed+1
	$(DBK_BUILD)/w128/Vpav_dbk_tb $(DBK_RUN) +verilator+seed+5
	$(VERILATOR) $(DBK_FLAGS) -GDATA_W=64 -Mdir $(DBK_BUILD)/w64 $(DBK_FILES)
	$(DBK_BUILD)/w64/Vpav_dbk_tb $(DBK_RUN) +verilator+seed+3
	$(VERILATOR) $(DBK_FLAGS) -GDATA_W=64 -GENGINE=1 -Mdir $(DBK_BUILD)/engine $(DBK_FILES)
	$(DBK_BUILD)/engine/Vpav_dbk_tb $(DBK_RUN) +verilator+seed+2
