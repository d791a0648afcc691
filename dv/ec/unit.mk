# -----------------------------------------------------------------------------
# unit.mk
# Entropy coder unit tests
# -----------------------------------------------------------------------------
EC_BUILD  := $(BUILD)/ec
EC_RUN    := +verilator+rand+reset+2 +verilator+seed+1
EC_CPP    := -CFLAGS -I$(CURDIR)/dv/model dv/ec/pav_ec_ref.cpp dv/model/pav_cavlc.cpp \
             dv/model/pav_cabac.cpp dv/model/pav_cabac_tables.cpp
EC_RTL    := -f $(RTL)/pav_sram_models.f -f $(RTL)/pav_common.f -f $(RTL)/pav_ec.f \
             $(RTL)/ec/pav_ec_chk.sv $(RTL)/lib/pav_fifo_chk.sv $(RTL)/ec/pav_ec_cabac_chk.sv \
             $(RTL)/ec/pav_ec_cabac_bin_chk.sv
EC_ENGINE := -DPAV_EC_ENGINE -CFLAGS -I$(CURDIR)/dv/common -f $(RTL)/pav_axi.f \
             -f dv/common/pav_axi_mem_bfm.f

.PHONY: test-ec
test-ec:
	$(VERILATOR) $(VFLAGS_TB) --top-module pav_ec_blk_tb -Mdir $(EC_BUILD) \
	  $(EC_RTL) dv/ec/pav_ec_blk_tb.sv $(EC_CPP)
	$(EC_BUILD)/Vpav_ec_blk_tb $(EC_RUN)
	$(VERILATOR) $(VFLAGS_TB) --top-module pav_ec_tb -Mdir $(EC_BUILD)/w128 \
	  $(EC_RTL) dv/ec/pav_ec_tb.sv $(EC_CPP)
	$(EC_BUILD)/w128/Vpav_ec_tb $(EC_RUN)
	$(VERILATOR) $(VFLAGS_TB) --top-module pav_ec_tb -Mdir $(EC_BUILD)/w64 -GAXI_DATA_WIDTH=64 \
	  -GMAX_WIDTH=352 $(EC_RTL) $(EC_ENGINE) dv/ec/pav_ec_tb.sv $(EC_CPP)
	$(EC_BUILD)/w64/Vpav_ec_tb +verilator+rand+reset+2 +verilator+seed+2

# CABAC arithmetic coder against the model's coder, and the design's tables
# against the model's
CABAC_BUILD := $(BUILD)/ec/cabac
CABAC_RTL   := rtl/pav_pkg.sv rtl/ec/pav_ec_pkg.sv rtl/lib/pav_clk_gate.sv rtl/lib/pav_fifo.sv \
               rtl/ec/pav_ec_cabac_range_tab.sv rtl/ec/pav_ec_cabac_init_tab.sv \
               rtl/ec/pav_ec_cabac_ctx.sv rtl/ec/pav_ec_cabac_arith.sv rtl/ec/pav_ec_cabac_out.sv \
               rtl/ec/pav_ec_cabac.sv rtl/lib/pav_fifo_chk.sv rtl/lib/pav_clk_gate_chk.sv \
               rtl/ec/pav_ec_cabac_chk.sv
CABAC_CPP   := -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/$(CABAC_BUILD) \
               dv/ec/pav_ec_cabac_ref.cpp dv/model/pav_cabac.cpp dv/model/pav_cabac_tables.cpp \
               dv/model/pav_cavlc.cpp

.PHONY: test-ec-cabac
test-ec-cabac:
	mkdir -p $(CABAC_BUILD)
	python3 rtl/ec/pav_ec_cabac_tab_gen.py $(CABAC_BUILD)/pav_ec_cabac_tables.h
	$(VERILATOR) $(VFLAGS_TB) --top-module pav_ec_cabac_tb -Mdir $(CABAC_BUILD) \
	  $(CABAC_RTL) dv/ec/pav_ec_cabac_tb.sv $(CABAC_CPP)
	$(CABAC_BUILD)/Vpav_ec_cabac_tb +verilator+rand+reset+2 +verilator+seed+3
# CABAC binarizer against the model's binarization
EC_CABAC_BIN_BUILD := $(BUILD)/ec/cabac_bin
EC_CABAC_BIN_CPP   := -CFLAGS -I$(CURDIR)/dv/model dv/ec/pav_ec_cabac_bin_ref.cpp \
                      dv/model/pav_cabac.cpp dv/model/pav_cavlc.cpp
EC_CABAC_BIN_RTL   := -f $(RTL)/pav_sram_models.f -f $(RTL)/pav_common.f -f $(RTL)/pav_ec.f \
                      $(RTL)/lib/pav_fifo_chk.sv $(RTL)/ec/pav_ec_cabac_bin_chk.sv
.PHONY: test-ec-cabac-bin
test-ec-cabac-bin:
	$(VERILATOR) $(VFLAGS_TB) --top-module pav_ec_cabac_bin_tb -Mdir $(EC_CABAC_BIN_BUILD) \
	  $(EC_CABAC_BIN_RTL) dv/ec/pav_ec_cabac_bin_tb.sv $(EC_CABAC_BIN_CPP)
	$(EC_CABAC_BIN_BUILD)/Vpav_ec_cabac_bin_tb $(EC_RUN)
	$(VERILATOR) $(VFLAGS_TB) --top-module pav_ec_cabac_bin_tb -Mdir $(EC_CABAC_BIN_BUILD)/w352 \
	  -GMAX_WIDTH=352 $(EC_CABAC_BIN_RTL) dv/ec/pav_ec_cabac_bin_tb.sv $(EC_CABAC_BIN_CPP)
	$(EC_CABAC_BIN_BUILD)/w352/Vpav_ec_cabac_bin_tb +verilator+rand+reset+2 +verilator+seed+2
