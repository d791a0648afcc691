# -----------------------------------------------------------------------------
# unit.mk
# AXI engine unit test at both bus widths
# -----------------------------------------------------------------------------
AXI_BUILD := $(BUILD)/axi
AXI_FLAGS := $(VFLAGS_TB) --top-module pav_axi_tb -CFLAGS -I$(CURDIR)/dv/common
AXI_FILES := -f $(RTL)/pav_common.f -f $(RTL)/pav_axi.f $(RTL)/axi/pav_axi_chk.sv $(RTL)/axi/pav_axi_rd_chk.sv \
             -f dv/common/pav_axi_mem_bfm.f dv/axi/pav_axi_tb.sv
AXI_SEEDS := 1 2 3

.PHONY: test-axi
test-axi:
	$(VERILATOR) $(AXI_FLAGS) -GDATA_W=128 -Mdir $(AXI_BUILD)/w128 $(AXI_FILES)
	$(VERILATOR) $(AXI_FLAGS) -GDATA_W=64 -Mdir $(AXI_BUILD)/w64 $(AXI_FILES)
	for seed in $(AXI_SEEDS); do for width in 128 64; do \
	  $(AXI_BUILD)/w$$width/Vpav_axi_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed || exit 1; done; done
