# -----------------------------------------------------------------------------
# unit.mk
# Fractional motion estimation testbench against the reference model
# -----------------------------------------------------------------------------
FME_BUILD := $(BUILD)/fme
FME_MODEL := $(filter-out dv/model/test_% dv/model/pav_model_cli.cpp,$(wildcard dv/model/*.cpp))
FME_FILES := -f $(RTL)/pav_common.f -f $(RTL)/pav_fme.f dv/fme/pav_fme_mon.sv dv/fme/pav_fme_tb.sv dv/fme/pav_fme_dpi.cpp \
             $(FME_MODEL)
FME_FLAGS := $(VFLAGS_TB) --top-module pav_fme_tb -CFLAGS -I$(CURDIR)/dv/model

.PHONY: test-fme
test-fme:
	@mkdir -p $(FME_BUILD)
	$(VERILATOR) $(FME_FLAGS) -GSEARCH_RANGE_X=64 -Mdir $(FME_BUILD)/r64 $(FME_FILES)
	$(FME_BUILD)/r64/Vpav_fme_tb +verilator+rand+reset+2 +verilator+seed+1
	$(FME_BUILD)/r64/Vpav_fme_tb +verilator+rand+reset+2 +verilator+seed+7
	$(VERILATOR) $(FME_FLAGS) -GSEARCH_RANGE_X=32 -Mdir $(FME_BUILD)/r32 $(FME_FILES)
	$(FME_BUILD)/r32/Vpav_fme_tb +verilator+rand+reset+2 +verilator+seed+3
