# -----------------------------------------------------------------------------
# unit.mk
# Transform unit testbench against the model kernels
# -----------------------------------------------------------------------------
TQ_BUILD := $(BUILD)/tq

# Loops of up to four passes are unrolled. With the default of 64, the checks
# of the testbench unrolled into one 10 MB function (12 MB of C++ against
# 3 MB) that took minutes to compile, while the test runs in seconds either
# way.
TQ_FLAGS := $(VFLAGS_TB) --top-module pav_tq_tb -CFLAGS -I$(CURDIR)/dv/model --unroll-count 4
# The length estimate shares the entropy coder's code tables and nC store
TQ_EC_FILES := $(addprefix $(RTL)/ec/,pav_ec_pkg.sv pav_ec_nc.sv pav_ec_coeff_token_tab.sv \
               pav_ec_total_zeros_tab.sv pav_ec_run_before_tab.sv pav_ec_cbp_tab.sv)
# The intra 4x4 loop reuses the intra search's reconstruction stage
TQ_INTRA_FILES := $(addprefix $(RTL)/intra/,pav_intra_pkg.sv pav_intra4_recon.sv)
TQ_FILES := -f $(RTL)/pav_common.f -f $(RTL)/pav_sram_models.f $(TQ_EC_FILES) $(TQ_INTRA_FILES) \
            -f $(RTL)/pav_tq.f \
            dv/tq/pav_tq_tb.sv dv/tq/pav_tq_dpi.cpp dv/model/pav_transform.cpp dv/model/pav_intra.cpp \
            dv/model/pav_cavlc.cpp dv/model/pav_cabac.cpp

.PHONY: test-tq
test-tq:
	$(VERILATOR) $(TQ_FLAGS) -Mdir $(TQ_BUILD) $(TQ_FILES)
	$(TQ_BUILD)/Vpav_tq_tb +verilator+rand+reset+2 +verilator+seed+1
	$(TQ_BUILD)/Vpav_tq_tb +verilator+rand+reset+2 +verilator+seed+7
