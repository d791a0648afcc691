# -----------------------------------------------------------------------------
# unit.mk
# Common library test: clock gate, FIFO and RAM wrappers
# -----------------------------------------------------------------------------

LIB_CHECKERS := $(RTL)/lib/pav_fifo_chk.sv $(RTL)/lib/pav_clk_gate_chk.sv

.PHONY: test-lib

test-lib:
	$(VERILATOR) $(VFLAGS_TB) --top-module pav_lib_tb -Mdir $(BUILD)/lib \
	  -f $(RTL)/pav_sram_models.f -f $(RTL)/pav_common.f $(LIB_CHECKERS) dv/lib/pav_lib_tb.sv
	$(BUILD)/lib/Vpav_lib_tb +verilator+rand+reset+2 +verilator+seed+1
