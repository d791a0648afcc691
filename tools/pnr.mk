# -----------------------------------------------------------------------------
# pnr.mk
# Layout, equivalence and netlist simulation commands
# -----------------------------------------------------------------------------

LAYPNR    ?= laypnr
EQCHECK   ?= eqcheck
FLOW_HOME ?= /opt/orfs/flow
FLOW_MAKE ?= make

PNR_BUILD  := $(BUILD)/pnr
PNR_CONFIG := pnr/config.mk

# Units laid out by make pnr, and how many run side by side. Each layout takes
# PNR_THREADS threads.
PNR_UNITS ?= $(SYN_UNITS)
PNR_JOBS  ?= 3

# 1 synthesizes each unit again before its layout, 0 takes the last netlist
PNR_SYNTH ?= 1

# Unit whose synthesized netlist is simulated from X, and its folder
PNR_SIM_UNIT ?= ctrl
PNR_SIM_DIR  ?= $(PNR_BUILD)/sim

PNR_THREADS ?= 2
EQ_BUDGET   ?= 1800

# Registers without a reset (storage and pipeline registers that are loaded
# before they are read) power up alike in both designs, as picked after the
# reset. Under the checker's default the AXI engine ran out of its budget with
# no answer. An empty value gives the default.
EQ_UNSET_REGISTERS ?= chosen_after_reset

# Mode replace: every run of the netlist from the reset has a run of the RTL,
# from the same reset and a power-up state that the checker picks, with the
# same outputs. In mode reset, where both power-up states are given, the
# deblocking filter and motion compensation got no answer within the budget.
EQ_MODE ?= replace

# Every unit with a file list can be laid out alone (make pnr-UNIT)
PNR_ALL_UNITS = $(SYN_UNITS)

# Reduced builds of units that do not finish at full size, as NAME=VALUE
# words in place of the synthesis parameters (PNR_UNIT_PARAMS)
pnr_params = $(if $(PNR_$(1)_PARAMS),$(PNR_$(1)_PARAMS),$(SYN_$(1)_PARAMS))

pnr_work    = $(abspath $(PNR_BUILD)/$(1))
pnr_results = $(call pnr_work,$(1))/results/ihp-sg13g2/$(1)/base

.PHONY: pnr $(addprefix pnr-,$(PNR_ALL_UNITS)) $(addprefix pnr-eq-,$(PNR_ALL_UNITS)) \
        $(addprefix pnr-unit-,$(PNR_ALL_UNITS)) pnr-sim

# Units of the design, as the top-level file list names them
PNR_DESIGN_UNITS = $(filter-out common,$(patsubst $(RTL)/pav_%.f,%,$(filter $(RTL)/pav_%.f,\
                   $(shell sed -n 's/^-f //p' $(RTL)/pav_top.f))))

# The units run side by side, each laid out and then checked, and then the
# unit netlist and the whole design are simulated. A unit passes only when its
# log holds the pass lines of its layout and of its equivalence check, so a
# unit whose run was stopped or never started fails as well. The target fails
# if any step did, or if a unit of the design is not in PNR_UNITS.
pnr:
	@mkdir -p $(PNR_BUILD)/sim
	@rm -f $(addprefix $(PNR_BUILD)/,$(addsuffix /failed.txt,$(PNR_UNITS) sim) $(addsuffix .log,$(PNR_UNITS)))
	@failed=; \
	for unit in $(filter-out $(PNR_ALL_UNITS),$(PNR_UNITS)); do failed="$$failed unknown-unit-$$unit"; done; \
	for unit in $(filter-out $(PNR_UNITS),$(PNR_DESIGN_UNITS)); do failed="$$failed not-laid-out-$$unit"; done; \
	units="$(filter $(PNR_ALL_UNITS),$(PNR_UNITS))"; \
	if [ -n "$$units" ]; then \
	  $(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-unit-,$(filter $(PNR_ALL_UNITS),$(PNR_UNITS))); fi; \
	$(MAKE) --no-print-directory pnr-sim || echo "pnr-sim" >> $(PNR_BUILD)/sim/failed.txt; \
	$(MAKE) --no-print-directory netlist-reset || echo "netlist-reset" >> $(PNR_BUILD)/sim/failed.txt; \
	$(MAKE) --no-print-directory netlist-top || echo "netlist-top" >> $(PNR_BUILD)/sim/failed.txt; \
	cat $(foreach unit,$(PNR_UNITS),$(PNR_BUILD)/$(unit)/summary.txt) $(PNR_BUILD)/sim/summary.txt \
	  $(NETLIST_BUILD)/reset/summary.txt $(NETLIST_BUILD)/top/summary.txt 2> /dev/null; \
	for unit in $$units; do \
	  if [ -f $(PNR_BUILD)/$$unit/failed.txt ]; then failed="$$failed $$(tr "\n" " " < $(PNR_BUILD)/$$unit/failed.txt)"; \
	  elif ! grep -q "^PASS pnr-$$unit$$" $(PNR_BUILD)/$$unit.log 2> /dev/null || \
	       ! grep -q "^PASS pnr-eq-$$unit:" $(PNR_BUILD)/$$unit.log; then failed="$$failed pnr-unit-$$unit(no result)"; fi; \
	done; \
	failed="$$failed $$(cat $(PNR_BUILD)/sim/failed.txt 2> /dev/null | tr "\n" " ")"; \
	if [ -n "$$(echo $$failed)" ]; then echo "FAIL pnr: $$(echo $$failed)"; exit 1; fi; \
	echo "PASS pnr ($(words $(PNR_UNITS)) units)"

# Layout and equivalence of one unit. The equivalence check runs even after a
# failed layout, as long as a routed netlist was written.
$(addprefix pnr-unit-,$(PNR_ALL_UNITS)): pnr-unit-%:
	@mkdir -p $(PNR_BUILD)
	@rm -f $(PNR_BUILD)/$*/failed.txt
	@failed=; \
	$(MAKE) --no-print-directory pnr-$* > $(PNR_BUILD)/$*.log 2>&1 || failed="pnr-$*"; \
	mkdir -p $(PNR_BUILD)/$*; \
	$(MAKE) --no-print-directory pnr-eq-$* >> $(PNR_BUILD)/$*.log 2>&1 || failed="$$failed pnr-eq-$*"; \
	grep "^PASS\|^FAIL" $(PNR_BUILD)/$*.log; \
	if [ -n "$$failed" ]; then echo "$$failed" > $(PNR_BUILD)/$*/failed.txt; exit 1; fi

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------

# The stock flow runs on the router with the synthesized netlist. Make
# variables of this call are cleared, so that none reaches the flow, and the
# flow is started by plain make, so that make -n does not run it.
$(addprefix pnr-,$(PNR_ALL_UNITS)): pnr-%:
	@command -v $(LAYPNR) > /dev/null || { echo "FAIL pnr-$*: router missing"; exit 1; }
	@[ -f $(FLOW_HOME)/Makefile ] || { echo "FAIL pnr-$*: no flow in $(FLOW_HOME)"; exit 1; }
	@if [ "$(PNR_SYNTH)" = 1 ]; then $(MAKE) --no-print-directory synth-$* SYN_STAGES=1 SYN_THREADS=$(PNR_THREADS) \
	  SYN_$*_PARAMS="$(call pnr_params,$*)" || exit 1; fi
	@[ -f $(SYN_BUILD)/$*/pav_$*.v ] || { echo "FAIL pnr-$*: no netlist"; exit 1; }
	@rm -rf $(PNR_BUILD)/$*
	@mkdir -p $(PNR_BUILD)/$*
	@{ echo "commit $$(git rev-parse --short HEAD)"; \
	   echo "changed $$(git status --porcelain -- rtl syn pnr tools | wc -l)"; \
	   echo "parameters $(call pnr_params,$*)"; } > $(PNR_BUILD)/$*/source.txt
	MAKEFLAGS= MAKELEVEL= $(FLOW_MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  WORK_HOME=$(call pnr_work,$*) OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_THREADS) \
	  PNR_UNIT=$* PNR_NETLIST=$(abspath $(SYN_BUILD)/$*/pav_$*.v) \
	  > $(PNR_BUILD)/$*/flow.log 2>&1 || { tail -20 $(PNR_BUILD)/$*/flow.log; echo "FAIL pnr-$*: flow"; exit 1; }
	@sh tools/pnr_check.sh $(call pnr_work,$*) $* | tee $(PNR_BUILD)/$*/check.txt; \
	  { grep -v "^PASS\|^FAIL" $(PNR_BUILD)/$*/check.txt; tr "\n" " " < $(PNR_BUILD)/$*/source.txt; echo; } \
	  > $(PNR_BUILD)/$*/summary.txt; \
	  grep -q "^PASS" $(PNR_BUILD)/$*/check.txt

# -----------------------------------------------------------------------------
# Equivalence of the routed netlist
# -----------------------------------------------------------------------------

# The checker refuses inputs in its working folder, so they lie in in/ below it.
# Synthesis merges registers that hold the same value from reset on, so the
# registers are free and both designs start from two cycles of reset, guided
# by the inner stages of synthesis.
$(addprefix pnr-eq-,$(PNR_ALL_UNITS)): pnr-eq-%:
	@command -v $(EQCHECK) > /dev/null || { echo "FAIL pnr-eq-$*: equivalence checker missing"; exit 1; }
	@[ -f $(call pnr_results,$*)/6_final.v ] || { echo "FAIL pnr-eq-$*: no routed netlist"; exit 1; }
	@[ -d $(SYN_BUILD)/$*/stages ] || { echo "FAIL pnr-eq-$*: no synthesis stages"; exit 1; }
	@rm -rf $(PNR_BUILD)/$*/eq
	@mkdir -p $(PNR_BUILD)/$*/eq/in
	$(GATESYN) ref --top pav_$* $(addprefix --lib ,$(SYN_LIBS)) -D PAV_ICG_CELL \
	  $(addprefix -G ,$(call pnr_params,$*)) -o $(PNR_BUILD)/$*/eq/in/ref.v \
	  --findings $(PNR_BUILD)/$*/eq/findings.txt $(call syn_sources,$*) \
	  > $(PNR_BUILD)/$*/eq/ref.log 2>&1 || { tail -20 $(PNR_BUILD)/$*/eq/ref.log; echo "FAIL pnr-eq-$*: reference"; exit 1; }
	@cp $(call pnr_results,$*)/6_final.v $(PNR_BUILD)/$*/eq/in/net.v
	@cp -r $(SYN_BUILD)/$*/stages $(PNR_BUILD)/$*/eq/in/st
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: 'pav_$*'"; \
	   echo "verilog_design2_top: 'pav_$*'"; \
	   libs=; for lib in $(SYN_LIBS); do libs="$$libs'$$lib', "; done; \
	   echo "liberty_files: [$${libs%, }]"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk']"; \
	   echo "mode: $(EQ_MODE)"; \
	   echo "reset: {rst_n: 0}"; \
	   echo "reset_cycles: 2"; \
	   $(if $(EQ_UNSET_REGISTERS),echo "unset_registers: $(EQ_UNSET_REGISTERS)";) \
	   echo "hints: ['in/st']"; \
	   echo "threads: $(PNR_THREADS)"; \
	   echo "budget_wall_s: $(EQ_BUDGET)"; \
	   echo "report_json: 'report.json'"; \
	   echo "log_file: 'eq.log'"; } > $(PNR_BUILD)/$*/eq/job.yaml
	@cd $(PNR_BUILD)/$*/eq && $(EQCHECK) --config job.yaml > run.log 2>&1; status=$$?; \
	  verdict=$$(grep -o "Verdict: .*" run.log | tail -1); \
	  echo "$* equivalence exit $$status $$verdict" > summary.txt; \
	  if [ $$status -ne 0 ]; then echo "FAIL pnr-eq-$*: exit $$status $$verdict"; exit 1; fi; \
	  echo "PASS pnr-eq-$*: $$verdict"
	@cat $(PNR_BUILD)/$*/eq/summary.txt >> $(PNR_BUILD)/$*/summary.txt

# -----------------------------------------------------------------------------
# Netlist simulation from X
# -----------------------------------------------------------------------------

PNR_CELL_MODELS := $(SYN_KIT)/sg13g2_stdcell/verilog/sg13g2_udp.v \
                   $(SYN_KIT)/sg13g2_stdcell/verilog/sg13g2_stdcell.v

# The synthesized netlist runs four-state from X, with the kit's cell models
# and the project's SRAM models, and without timing. A netlist older than its
# sources fails, as it may not be the design that was laid out.
pnr-sim:
	@command -v $(POPPY) > /dev/null || { echo "FAIL pnr-sim: simulator missing"; exit 1; }
	@[ -f $(SYN_BUILD)/$(PNR_SIM_UNIT)/pav_$(PNR_SIM_UNIT).v ] || { echo "FAIL pnr-sim: no netlist"; exit 1; }
	@newer=$$(find $(call syn_sources,$(PNR_SIM_UNIT)) $(SYN_SDC) tools/synth.tcl \
	  -newer $(SYN_BUILD)/$(PNR_SIM_UNIT)/pav_$(PNR_SIM_UNIT).v | head -1); \
	  [ -z "$$newer" ] || { echo "FAIL pnr-sim: $$newer is newer than the netlist, synthesize again"; exit 1; }
	@rm -rf $(PNR_SIM_DIR)
	@mkdir -p $(PNR_SIM_DIR)
	python3 syn/netlist_reset_tb.py $(SYN_BUILD)/$(PNR_SIM_UNIT)/pav_$(PNR_SIM_UNIT).v pav_$(PNR_SIM_UNIT) \
	  $(PNR_SIM_DIR)/pav_$(PNR_SIM_UNIT)_reset_tb.sv
	timeout 900 $(POPPY) sim -nospecify --threads 1 --build-threads 1 --seed 1 \
	  --top pav_$(PNR_SIM_UNIT)_reset_tb $(PNR_CELL_MODELS) $(filter-out $(RTL)/lib/pav_clk_gate.sv,$(CELL_SOURCES)) \
	  $(SYN_BUILD)/$(PNR_SIM_UNIT)/pav_$(PNR_SIM_UNIT).v $(PNR_SIM_DIR)/pav_$(PNR_SIM_UNIT)_reset_tb.sv \
	  > $(PNR_SIM_DIR)/run.log 2>&1; status=$$?; \
	  grep "^X \|^outputs\|^unknown" $(PNR_SIM_DIR)/run.log; \
	  { echo "$(PNR_SIM_UNIT) reset from X exit $$status"; grep "^unknown" $(PNR_SIM_DIR)/run.log; } \
	    > $(PNR_SIM_DIR)/summary.txt; \
	  if [ $$status -ne 0 ] || ! grep -q "^PASS reset from X" $(PNR_SIM_DIR)/run.log; then \
	    tail -5 $(PNR_SIM_DIR)/run.log; echo "FAIL pnr-sim"; exit 1; fi
	@echo "PASS pnr-sim ($(PNR_SIM_UNIT))"
