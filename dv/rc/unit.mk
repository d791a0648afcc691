# -----------------------------------------------------------------------------
# unit.mk
# Rate control unit test
# -----------------------------------------------------------------------------
RC_BUILD := $(BUILD)/rc
RC_FILES := -f $(RTL)/pav_sram_models.f -f $(RTL)/pav_common.f -f $(RTL)/pav_rc.f \
            $(RTL)/lib/pav_fifo_chk.sv $(RTL)/lib/pav_clk_gate_chk.sv $(RTL)/rc/pav_rc_chk.sv dv/rc/pav_rc_tb.sv \
            dv/rc/pav_rc_ref.cpp
RC_RUN   := +verilator+rand+reset+2 +verilator+seed+1

.PHONY: test-rc
test-rc:
	$(VERILATOR) $(VFLAGS_TB) --top-module pav_rc_tb -Mdir $(RC_BUILD) $(RC_FILES)
	$(RC_BUILD)/Vpav_rc_tb $(RC_RUN)
