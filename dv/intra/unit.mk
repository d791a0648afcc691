# -----------------------------------------------------------------------------
# unit.mk
# Intra search testbench against the model
# -----------------------------------------------------------------------------
INTRA_BUILD := $(BUILD)/intra
INTRA_FLAGS := $(VFLAGS_TB) --top-module pav_intra_tb -CFLAGS -I$(CURDIR)/dv/model
INTRA_FILES := -f $(RTL)/pav_common.f -f $(RTL)/pav_intra.f dv/intra/pav_intra_tb.sv \
               dv/intra/pav_intra_dpi.cpp dv/model/pav_stage.cpp dv/model/pav_transform.cpp \
               dv/model/pav_intra.cpp dv/model/pav_cavlc.cpp

# Mode scoring on its own, with directed block streams
INTRA_SCORE_BUILD := $(BUILD)/intra_score
INTRA_SCORE_FILES := -f $(RTL)/pav_common.f $(RTL)/intra/pav_intra_pkg.sv \
                     $(RTL)/intra/pav_intra_score.sv dv/intra/pav_intra_score_tb.sv

.PHONY: test-intra
test-intra:
	@mkdir -p $(INTRA_BUILD)
	$(VERILATOR) $(INTRA_FLAGS) -Mdir $(INTRA_BUILD) $(INTRA_FILES)
	$(INTRA_BUILD)/Vpav_intra_tb +verilator+rand+reset+2 +verilator+seed+1
	$(INTRA_BUILD)/Vpav_intra_tb +verilator+rand+reset+2 +verilator+seed+7
	@mkdir -p $(INTRA_SCORE_BUILD)
	$(VERILATOR) $(VFLAGS_TB) --top-module pav_intra_score_tb -Mdir $(INTRA_SCORE_BUILD) $(INTRA_SCORE_FILES)
	$(INTRA_SCORE_BUILD)/Vpav_intra_score_tb +verilator+rand+reset+2 +verilator+seed+1
