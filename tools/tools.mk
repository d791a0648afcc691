# -----------------------------------------------------------------------------
# tools.mk
# Synthesis and simulator commands of the tool set
# -----------------------------------------------------------------------------

GATESYN ?= gatesyn
POPPY   ?= poppy

# Clock gate and SRAM models are read as trusted cells, never as design
CELL_SOURCES := $(RTL)/lib/pav_clk_gate.sv $(shell sh syn/flist.sh $(RTL)/pav_sram_models.f)
ELAB_SOURCES  = $(filter-out $(CELL_SOURCES),$(shell sh syn/flist.sh $(TOP_LIST)))

.PHONY: elab $(addprefix elab-,$(BUILDS))

elab: $(addprefix elab-,$(BUILDS))

# Refuses latches outside the clock gate, loops, undriven and multiply driven nets
$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab
	@command -v $(GATESYN) > /dev/null || { echo "FAIL elab-$*: synthesis tool missing"; exit 1; }
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches --blackbox pav_clk_gate \
	  $(addprefix --ours ,$(CELL_SOURCES)) $(call build_params,$*) $(ELAB_SOURCES) \
	  > $(BUILD)/elab/$*.log 2>&1 || { cat $(BUILD)/elab/$*.log; echo "FAIL elab-$*"; exit 1; }
	@! grep -q "ERROR" $(BUILD)/elab/$*.log || { cat $(BUILD)/elab/$*.log; echo "FAIL elab-$*"; exit 1; }
	@echo "PASS elab-$*"

# -----------------------------------------------------------------------------
# Four-state simulation
# -----------------------------------------------------------------------------

# The design starts from random values (random) or from X throughout (x)
SIM4_START ?= random
SIM4_BUILD := $(BUILD)/tools/4state/$(SIM4_START)
SIM4_SEED  := 1
SIM4_FLAGS := --threads 2 --build-threads 2

# Testbench top, design modules started from random state, sources and options.
# The two self-tests of testbench parts hold no design and start from X.
SIM4_axi-mem_TOP   := pav_axi_mem_tb
SIM4_axi-mem_DUT   :=
SIM4_axi-mem_ARGS  =  -GDATA_WIDTH=128 -I dv/common $(AXI_MEM_FILES)

SIM4_apb-driver_TOP  := pav_apb_driver_tb
SIM4_apb-driver_DUT  :=
SIM4_apb-driver_ARGS =  $(APB_DRIVER_FILES)

SIM4_lib_TOP       := pav_lib_tb
SIM4_lib_DUT       := pav_clk_gate pav_fifo pav_ram_sp pav_ram_tp
SIM4_lib_ARGS      =  -f $(RTL)/pav_sram_models.f -f $(RTL)/pav_common.f $(LIB_CHECKERS) \
                      dv/lib/pav_lib_tb.sv

SIM4_ctrl_TOP      := pav_ctrl_tb
SIM4_ctrl_DUT      := pav_ctrl
SIM4_ctrl_ARGS     =  -f $(RTL)/pav_common.f -f $(RTL)/pav_ctrl.f dv/common/pav_apb_tb_if.sv \
                      dv/common/pav_apb_driver.sv dv/ctrl/pav_ctrl_tb_stage.sv dv/ctrl/pav_ctrl_tb.sv

SIM4_axi_TOP       := pav_axi_tb
SIM4_axi_DUT       := pav_axi
SIM4_axi_ARGS      =  -GDATA_W=128 -I dv/common $(AXI_FILES) +seed=$(SIM4_SEED)

SIM4_ime_TOP       := pav_ime_tb
SIM4_ime_DUT       := pav_ime
SIM4_ime_ARGS      =  -GSEARCH_RANGE_X=64 $(IME_FILES)

SIM4_mc_TOP        := pav_mc_tb
SIM4_mc_DUT        := pav_mc
SIM4_mc_ARGS       =  -I dv/model $(MC_FILES)

SIM4_md_TOP        := pav_md_tb
SIM4_md_DUT        := pav_md
SIM4_md_ARGS       =  -GMAX_WIDTH=1920 -GSEARCH_RANGE_X=64 -I dv/model $(MD_FILES)

SIM4_dbk_TOP       := pav_dbk_tb
SIM4_dbk_DUT       := pav_dbk
SIM4_dbk_ARGS      =  -GDATA_W=128 -I dv/model -I dv/common $(DBK_FILES)

SIM4_ec-block_TOP  := pav_ec_blk_tb
SIM4_ec-block_DUT  := pav_ec_walk pav_ec_emit pav_fifo
SIM4_ec-block_ARGS =  -I dv/model $(EC_RTL) dv/ec/pav_ec_blk_tb.sv $(filter-out -CFLAGS -I%,$(EC_CPP))

SIM4_ec_TOP        := pav_ec_tb
SIM4_ec_DUT        := pav_ec
SIM4_ec_ARGS       =  -I dv/model $(EC_RTL) dv/ec/pav_ec_tb.sv $(filter-out -CFLAGS -I%,$(EC_CPP))

SIM4_ec-cabac-bin_TOP  := pav_ec_cabac_bin_tb
SIM4_ec-cabac-bin_DUT  := pav_ec_cabac_bin
SIM4_ec-cabac-bin_ARGS =  -I dv/model $(EC_CABAC_BIN_RTL) dv/ec/pav_ec_cabac_bin_tb.sv \
                          $(filter-out -CFLAGS -I%,$(EC_CABAC_BIN_CPP))

SIM4_fme_TOP       := pav_fme_tb
SIM4_fme_DUT       := pav_fme
SIM4_fme_ARGS      =  -GSEARCH_RANGE_X=64 -I dv/model $(FME_FILES)

SIM4_intra_TOP     := pav_intra_tb
SIM4_intra_DUT     := pav_intra
SIM4_intra_ARGS    =  -I dv/model $(INTRA_FILES)

SIM4_tq_TOP        := pav_tq_tb
SIM4_tq_DUT        := pav_tq
SIM4_tq_ARGS       =  -I dv/model $(TQ_FILES)

SIM4_wcache_TOP    := pav_wcache_tb
SIM4_wcache_DUT    := pav_wcache
SIM4_wcache_ARGS   =  -GSEARCH_RANGE_X=64 -GDATA_W=128 +seed=$(SIM4_SEED) $(WCACHE_SOURCES)

# Testbenches in the tree, units in pipeline order
SIM4_UNITS := axi-mem apb-driver lib ctrl axi $(if $(wildcard dv/wcache/unit.mk),wcache) ime \
              $(if $(wildcard dv/fme/unit.mk),fme) $(if $(wildcard dv/intra/unit.mk),intra) md \
              $(if $(wildcard dv/tq/unit.mk),tq) mc $(if $(wildcard dv/dbk/unit.mk),dbk) \
              $(if $(wildcard dv/ec/unit.mk),ec-block ec ec-cabac-bin)

.PHONY: test-4state $(addprefix test-4state-,$(SIM4_UNITS) top)

SIM4_TESTS := $(SIM4_UNITS) top

# Every testbench runs, then the target fails if any one did
test-4state:
	@echo "Simulator runs: $(SIM4_TESTS)"
	@failed=; for unit in $(SIM4_TESTS); do \
	  $(MAKE) --no-print-directory test-4state-$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "FAIL test-4state:$$failed"; exit 1; fi; \
	echo "PASS test-4state ($(words $(SIM4_TESTS)) testbenches)"

$(addprefix test-4state-,$(SIM4_UNITS)): test-4state-%:
	@POPPY=$(POPPY) sh tools/poppy_run.sh $* $(SIM4_BUILD)/$* $(SIM4_SEED) \
	  "$(if $(filter random,$(SIM4_START)),$(SIM4_$*_DUT))" \
	  $(SIM4_FLAGS) --top $(SIM4_$*_TOP) $(SIM4_$*_ARGS)

# The top-level harness is C++, so it runs in the simulator's Verilator-style
# build. That build has two states only, and its registers start from random
# values drawn by the run's seed.
test-4state-top:
	@mkdir -p $(SIM4_BUILD)/top
	@command -v $(POPPY) > /dev/null || { echo "FAIL test-4state-top: simulator missing"; exit 1; }
	$(POPPY) verilate $(TOP_TB_FLAGS) -Mdir $(SIM4_BUILD)/top/obj $(TOP_TB_RTL) $(TOP_TB_CPP) \
	  > $(SIM4_BUILD)/top/build.log 2>&1 || { tail -20 $(SIM4_BUILD)/top/build.log; \
	  echo "FAIL test-4state-top: build"; exit 1; }
	timeout 900 $(SIM4_BUILD)/top/obj/Vpav_top --group control --seed $(SIM4_SEED) $(TOP_TB_RUN) \
	  +verilator+seed+$(SIM4_SEED) > $(SIM4_BUILD)/top/run.log 2>&1 || { tail -20 $(SIM4_BUILD)/top/run.log; \
	  echo "FAIL test-4state-top: run"; exit 1; }
	@grep "^PASS" $(SIM4_BUILD)/top/run.log || { echo "FAIL test-4state-top: no PASS line"; exit 1; }
	@echo "PASS test-4state-top"

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

SYN_BUILD    := $(BUILD)/syn
SYN_SDC      := syn/pav.sdc
SYN_KIT      := $(PDK_ROOT)/ihp-sg13g2/libs.ref
SYN_TECH_LEF := $(SYN_KIT)/sg13g2_stdcell/lef/sg13g2_tech.lef
SYN_CELL_LIB := $(SYN_KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib

# Slow-corner models of every SRAM macro that the RAM wrappers instantiate
SYN_MACROS    = $(basename $(notdir $(filter $(RTL)/lib/sram_models/RM_IHPSG13_%,$(shell sh syn/flist.sh $(RTL)/pav_sram_models.f))))
SYN_MACRO_LIB = $(foreach macro,$(SYN_MACROS),$(SYN_KIT)/sg13g2_sram/lib/$(macro)_slow_1p08V_125C.lib)
SYN_LIBS      = $(SYN_CELL_LIB) $(SYN_MACRO_LIB)

# Inner stages of synthesis for the equivalence check of the layout (1)
SYN_STAGES ?= 0
SYN_THREADS ?= 2

# Arrays over this size must sit in SRAM macros behind the RAM wrappers
SYN_MEMORY_BITS ?= 4096

# Reads past an end (SV-276) and constant register bits (FLOW-050) that stay,
# each with its reason
SYN_WAIVERS := tools/synth_waivers.tsv

# Units and their parameters at the default build
SYN_ctrl_PARAMS   := MAX_WIDTH=1920 SEARCH_RANGE_X=64 AXI_DATA_WIDTH=128
SYN_axi_PARAMS    := DATA_W=128
SYN_wcache_PARAMS := MAX_WIDTH=1920 SEARCH_RANGE_X=64 DATA_W=128
SYN_ime_PARAMS    := SEARCH_RANGE_X=64
SYN_fme_PARAMS    := SEARCH_RANGE_X=64
SYN_intra_PARAMS  :=
SYN_md_PARAMS     := MAX_WIDTH=1920 SEARCH_RANGE_X=64
SYN_tq_PARAMS     := MAX_WIDTH=1920
SYN_mc_PARAMS     :=
SYN_dbk_PARAMS    := MAX_WIDTH=1920 DATA_W=128
SYN_ec_PARAMS     := MAX_WIDTH=1920 DATA_W=128
SYN_rc_PARAMS     :=
SYN_top_PARAMS    := MAX_WIDTH=1920 SEARCH_RANGE_X=64 AXI_DATA_WIDTH=128

# Modules built ahead of the unit top that will instantiate them, each with the
# file list of its unit. They run on their own target, outside make synth.
SYN_EXTRA_UNITS         := ec_cabac_bin
SYN_ec_cabac_bin_LIST   := ec
SYN_ec_cabac_bin_PARAMS := MAX_WIDTH=1920

# Files of other units that a unit instantiates: the transform's length uses
# the entropy coder's code tables, and its intra 4x4 loop the intra search's
# reconstruction stage
SYN_tq_SHARED := $(addprefix $(RTL)/ec/,pav_ec_pkg.sv pav_ec_nc.sv pav_ec_coeff_token_tab.sv \
                 pav_ec_total_zeros_tab.sv pav_ec_run_before_tab.sv pav_ec_cbp_tab.sv) \
                 $(addprefix $(RTL)/intra/,pav_intra_pkg.sv pav_intra4_recon.sv)

# Each word once, in the order of its first place
syn_unique = $(if $(1),$(firstword $(1)) $(call syn_unique,$(filter-out $(firstword $(1)),$(1))))

# Design sources of a unit, with the clock gate wrapper on its cell branch. The
# top-level list repeats the common one.
syn_sources = $(call syn_unique,$(filter-out $(CELL_SOURCES),$(shell sh syn/flist.sh $(RTL)/pav_common.f) \
              $(SYN_$(1)_SHARED) \
              $(shell sh syn/flist.sh $(RTL)/pav_$(or $(SYN_$(1)_LIST),$(1)).f))) \
              $(RTL)/lib/pav_clk_gate.sv

# Units whose file list is in the tree, in pipeline order
SYN_UNITS := $(foreach unit,ctrl axi wcache ime fme intra md tq mc dbk ec rc,$(if $(wildcard $(RTL)/pav_$(unit).f),$(unit)))

# The whole design, synthesized after its units
SYN_WHOLE := top

.PHONY: synth $(addprefix synth-,$(SYN_UNITS) $(SYN_EXTRA_UNITS) $(SYN_WHOLE))

# Every unit runs, then the table is written and the target fails if a unit
# has no netlist, misses the clock or has a warning that is not waived
synth:
	@mkdir -p $(SYN_BUILD)
	@failed=; for unit in $(SYN_UNITS) $(SYN_WHOLE); do \
	  $(MAKE) --no-print-directory synth-$$unit || failed="$$failed $$unit"; \
	done; \
	sh tools/synth_table.sh $(SYN_BUILD) $(SYN_UNITS) $(SYN_WHOLE) > $(SYN_BUILD)/summary.rst; table=$$?; \
	cat $(SYN_BUILD)/summary.rst; \
	if [ -n "$$failed" ] || [ $$table -ne 0 ]; then echo "FAIL synth:$$failed"; exit 1; fi; \
	echo "PASS synth ($(words $(SYN_UNITS)) units and the whole design)"

$(addprefix synth-,$(SYN_UNITS) $(SYN_EXTRA_UNITS) $(SYN_WHOLE)): synth-%:
	@rm -rf $(SYN_BUILD)/$*
	@mkdir -p $(SYN_BUILD)/$*
	@command -v $(GATESYN) > /dev/null || { echo "FAIL synth-$*: synthesis tool missing"; exit 1; }
	@for file in $(SYN_LIBS) $(SYN_TECH_LEF); do \
	  [ -f $$file ] || { echo "FAIL synth-$*: no $$file"; exit 1; }; done
	SYN_STAGES=$(SYN_STAGES) SYN_THREADS=$(SYN_THREADS) $(GATESYN) tools/synth.tcl pav_$* $(SYN_BUILD)/$* $(SYN_SDC) $(SYN_TECH_LEF) "$(SYN_LIBS)" \
	  "$(SYN_$*_PARAMS)" $(SYN_MEMORY_BITS) $(call syn_sources,$*) \
	  > $(SYN_BUILD)/$*/synth.log 2>&1 || { tail -20 $(SYN_BUILD)/$*/synth.log; echo "FAIL synth-$*"; exit 1; }
	@grep "FLOW-04[026]" $(SYN_BUILD)/$*/synth.log
	@sh tools/synth_warnings.sh $(SYN_BUILD)/$*/synth.log $* $(SYN_WAIVERS)

# The CABAC coder on its own, read with the entropy coder's sources
.PHONY: synth-ec-cabac
synth-ec-cabac:
	@rm -rf $(SYN_BUILD)/ec_cabac
	@mkdir -p $(SYN_BUILD)/ec_cabac
	@command -v $(GATESYN) > /dev/null || { echo "FAIL synth-ec-cabac: synthesis tool missing"; exit 1; }
	@for file in $(SYN_LIBS) $(SYN_TECH_LEF); do \
	  [ -f $$file ] || { echo "FAIL synth-ec-cabac: no $$file"; exit 1; }; done
	$(GATESYN) tools/synth.tcl pav_ec_cabac $(SYN_BUILD)/ec_cabac $(SYN_SDC) $(SYN_TECH_LEF) \
	  "$(SYN_LIBS)" "" $(SYN_MEMORY_BITS) $(call syn_sources,ec) \
	  > $(SYN_BUILD)/ec_cabac/synth.log 2>&1 || { tail -20 $(SYN_BUILD)/ec_cabac/synth.log; \
	  echo "FAIL synth-ec-cabac"; exit 1; }
	@grep "FLOW-04[026]" $(SYN_BUILD)/ec_cabac/synth.log
	@sh tools/synth_warnings.sh $(SYN_BUILD)/ec_cabac/synth.log ec_cabac $(SYN_WAIVERS)
	@sh tools/synth_table.sh $(SYN_BUILD) ec_cabac

# -----------------------------------------------------------------------------
# Whole-design netlist in simulation
# -----------------------------------------------------------------------------

NETLIST_BUILD := $(BUILD)/netlist
NETLIST_TOP   := $(SYN_BUILD)/top/pav_top.v

# Short encodes compared with the model: I and P pictures of 80x56 under
# CAVLC, and of 128x96 with I_PCM macroblocks under CABAC
NETLIST_TESTS ?= model_match,cabac_encode_ipcm_128x96
NETLIST_CASES := $(CASES_OUT)/pcmpatch_128x96.nv12

# The harness of make test-top without coverage, probes, checkers and the
# trace monitor, which reach into the RTL hierarchy. The simulator's runtime
# has no coverage file name, so the coverage file hook is left out as well.
NETLIST_TB_FLAGS = $(filter-out --binary $(VFLAGS_COV),$(VFLAGS_TB)) --cc --exe --build --top-module pav_top \
                   -CFLAGS -I$(CURDIR)/dv/common -CFLAGS -I$(CURDIR)/dv/top
NETLIST_SOURCES  = $(PNR_CELL_MODELS) $(filter-out $(RTL)/lib/pav_clk_gate.sv,$(CELL_SOURCES)) $(NETLIST_TOP)

.PHONY: netlist-top netlist-reset

# The simulator's Verilator-style build takes the kit's cell models, UDPs
# included. It has two states, and registers without a reset start from
# drawn values. A netlist older than its sources fails.
netlist-top: $(NETLIST_CASES)
	@command -v $(POPPY) > /dev/null || { echo "FAIL netlist-top: simulator missing"; exit 1; }
	@[ -f $(NETLIST_TOP) ] || { echo "FAIL netlist-top: no netlist, run make synth-top"; exit 1; }
	@newer=$$(find $(call syn_sources,top) $(SYN_SDC) tools/synth.tcl -newer $(NETLIST_TOP) | head -1); \
	  [ -z "$$newer" ] || { echo "FAIL netlist-top: $$newer is newer than the netlist, run make synth-top"; exit 1; }
	@rm -rf $(NETLIST_BUILD)/top
	@mkdir -p $(NETLIST_BUILD)/top
	$(POPPY) verilate $(NETLIST_TB_FLAGS) -Mdir $(NETLIST_BUILD)/top/obj $(NETLIST_SOURCES) \
	  $(TOP_TB_CPP) $(STREAM_CPP) $(TOP_MODEL) > $(NETLIST_BUILD)/top/build.log 2>&1 || \
	  { tail -20 $(NETLIST_BUILD)/top/build.log; echo "FAIL netlist-top: build"; exit 1; }
	timeout 7200 $(NETLIST_BUILD)/top/obj/Vpav_top --test $(NETLIST_TESTS) --seed 1 $(TOP_TB_RUN) \
	  +verilator+seed+1 > $(NETLIST_BUILD)/top/run.log 2>&1; status=$$?; \
	  grep "^  pass\|^  fail\|^  KNOWN\|^PASS\|^FAIL" $(NETLIST_BUILD)/top/run.log \
	    | tee $(NETLIST_BUILD)/top/summary.txt; \
	  if [ $$status -ne 0 ] || ! grep -q "^PASS top seed 1, [0-9]* tests, 0 known failures" \
	    $(NETLIST_BUILD)/top/run.log; then tail -20 $(NETLIST_BUILD)/top/run.log; \
	    echo "FAIL netlist-top"; exit 1; fi
	@echo "PASS netlist-top ($(NETLIST_TESTS))"

# The whole design from X in four states, as make pnr-sim runs a unit
netlist-reset:
	@$(MAKE) --no-print-directory pnr-sim PNR_SIM_UNIT=top PNR_SIM_DIR=$(NETLIST_BUILD)/reset || \
	  { echo "FAIL netlist-reset"; exit 1; }
	@echo "PASS netlist-reset"

# -----------------------------------------------------------------------------
# Layout, equivalence and netlist simulation
# -----------------------------------------------------------------------------

include tools/pnr.mk

# Four-state run of the CABAC coder, a further test of mutant M50
include tools/poppy_cabac.mk
