# -----------------------------------------------------------------------------
# power.mk
# Switching activity and power of the synthesized encoder
# -----------------------------------------------------------------------------

POWER_BUILD := $(BUILD)/power
POWER_SIM   := $(TOP_TB_BUILD)/power
POWER_BIN   := $(POWER_SIM)/Vpav_top
STA         ?= sta

# Typical corner of the cells and macros (1.20 V, 25 C)
POWER_KIT      := $(PDK_ROOT)/ihp-sg13g2/libs.ref
POWER_CELL_LIB := $(POWER_KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
POWER_LIBS      = $(POWER_CELL_LIB) $(foreach macro,$(SYN_MACROS),$(POWER_KIT)/sg13g2_sram/lib/$(macro)_typ_1p20V_25C.lib)

# The tracing build runs without coverage. SAIF from this simulator needs
# --trace-underscore, or the names that start with an underscore are lost.
# Arrays and wide vectors are traced whole, because the register bits that
# they hold would otherwise get no activity.
POWER_TB_FLAGS := $(filter-out --coverage-line --coverage-user,$(TOP_TB_FLAGS)) --trace-saif \
                  --trace-max-array 65536 --trace-max-width 65536 \
                  --trace-underscore

# Scenes: the moving P pictures of the cycle measurement and the static scene
# of the enable measurement, each traced from its first P picture
POWER_SCENES       := moving static
POWER_moving_TEST  := measure_cycles_per_macroblock
POWER_static_TEST  := measure_static_enables
POWER_FROM         ?= 400000
POWER_CASES        := $(addprefix $(CASES_OUT)/,rotate_640x360.nv12 smptebars_640x360.nv12)

# Power of the whole-design netlist at 96 MHz: activity (a SAIF file or
# default), report
power_run = POWER_NETLIST=$(SYN_BUILD)/top/pav_top.v POWER_TOP=pav_top POWER_SDC=$(SYN_SDC) \
            POWER_ACTIVITY=$(1) POWER_REPORT=$(2) POWER_LIBS="$(POWER_LIBS)" $(STA) -no_splash -exit syn/power.tcl

# Routed units: the layout folder of make pnr-UNIT, or another tree's
POWER_LAYOUTS ?= $(PNR_BUILD)
power_routed  = $(POWER_LAYOUTS)/$(1)/results/ihp-sg13g2/$(1)/base/6_final
POWER_ROUTED  = $(foreach unit,$(SYN_UNITS),$(if $(wildcard $(call power_routed,$(unit)).spef),$(unit)))

.PHONY: power power-default power-routed $(addprefix power-,$(POWER_SCENES))

$(POWER_BIN): $(STREAM_BIN_SOURCES) | $(TOP_TB_BUILD)
	$(VERILATOR) $(POWER_TB_FLAGS) -Mdir $(POWER_SIM) $(TOP_TB_RTL) $(STREAM_SV) $(TOP_TB_CPP) \
	  $(STREAM_CPP) $(TOP_MODEL)

# Activity of one scene from the RTL run
$(POWER_BUILD)/%_rtl.saif: $(POWER_BIN) $(POWER_CASES)
	@mkdir -p $(POWER_BUILD)
	$(POWER_BIN) --test $(POWER_$*_TEST) --seed 1 $(TOP_TB_RUN) +verilator+seed+1 \
	  --saif $@.part --saif-from $(POWER_FROM) > $(POWER_BUILD)/$*_sim.log 2>&1 || \
	  { tail -20 $(POWER_BUILD)/$*_sim.log; echo "FAIL power-$*: simulation"; exit 1; }
	@grep -q "^PASS" $(POWER_BUILD)/$*_sim.log || { echo "FAIL power-$*: no PASS line"; exit 1; }
	@mv $@.part $@

# The register bits of the RTL run are placed on the flip-flops of the
# whole-design netlist, and the power tool propagates the rest
$(addprefix power-,$(POWER_SCENES)): power-%: $(POWER_BUILD)/%_rtl.saif
	@[ -f $(SYN_BUILD)/top/pav_top.v ] || { echo "FAIL power-$*: no netlist, run make synth-top"; exit 1; }
	@command -v $(STA) > /dev/null || { echo "FAIL power-$*: no timing and power tool"; exit 1; }
	python3 syn/saif_registers.py $(SYN_BUILD)/top/pav_top.v pav_top $< TOP/pav_top \
	  $(POWER_BUILD)/$*.saif | tee $(POWER_BUILD)/$*_placed.txt
	$(call power_run,$(POWER_BUILD)/$*.saif,$(POWER_BUILD)/$*_instances.txt) > $(POWER_BUILD)/$*_sta.log 2>&1 || \
	  { tail -20 $(POWER_BUILD)/$*_sta.log; echo "FAIL power-$*: power analysis"; exit 1; }
	python3 syn/power_units.py $(SYN_BUILD)/top/pav_top.v $(POWER_BUILD)/$*_instances.txt pav_top $(POWER_BUILD)/$*.txt
	@grep -q "^design" $(POWER_BUILD)/$*.txt || { echo "FAIL power-$*: no total"; exit 1; }
	@cat $(POWER_BUILD)/$*.txt

# Default activity of the power tool, for comparison
power-default:
	@[ -f $(SYN_BUILD)/top/pav_top.v ] || { echo "FAIL power-default: no netlist, run make synth-top"; exit 1; }
	@mkdir -p $(POWER_BUILD)
	$(call power_run,default,$(POWER_BUILD)/default_instances.txt) > $(POWER_BUILD)/default_sta.log 2>&1 || \
	  { tail -20 $(POWER_BUILD)/default_sta.log; echo "FAIL power-default: power analysis"; exit 1; }
	python3 syn/power_units.py $(SYN_BUILD)/top/pav_top.v $(POWER_BUILD)/default_instances.txt pav_top \
	  $(POWER_BUILD)/default.txt
	@grep -q "^design" $(POWER_BUILD)/default.txt || { echo "FAIL power-default: no total"; exit 1; }
	@cat $(POWER_BUILD)/default.txt

# Each routed unit with its parasitics and clock tree, under the activity of
# its own scope in each scene. Its ports meet interfaces, which the SAIF file
# holds apart, so the inputs keep the default activity.
power-routed: $(addprefix $(POWER_BUILD)/,$(addsuffix _rtl.saif,$(POWER_SCENES)))
	@[ -n "$(POWER_ROUTED)" ] || { echo "FAIL power-routed: no routed unit in $(POWER_LAYOUTS)"; exit 1; }
	@for unit in $(POWER_ROUTED); do for scene in $(POWER_SCENES); do \
	  layout=$(POWER_LAYOUTS)/$$unit/results/ihp-sg13g2/$$unit/base/6_final; \
	  python3 syn/saif_registers.py $$layout.v pav_$$unit $(POWER_BUILD)/$${scene}_rtl.saif TOP/pav_top/u_$$unit \
	    $(POWER_BUILD)/routed_$${unit}_$$scene.saif || exit 1; \
	  POWER_NETLIST=$$layout.v POWER_TOP=pav_$$unit POWER_SDC=$(SYN_SDC) POWER_SPEF=$$layout.spef \
	    POWER_ACTIVITY=$(POWER_BUILD)/routed_$${unit}_$$scene.saif \
	    POWER_REPORT=$(POWER_BUILD)/routed_$${unit}_$${scene}_instances.txt \
	    POWER_LIBS="$(POWER_LIBS)" $(STA) -no_splash -exit syn/power.tcl \
	    > $(POWER_BUILD)/routed_$${unit}_$${scene}_sta.log 2>&1 || { echo "FAIL power-routed: $$unit $$scene"; exit 1; }; \
	  python3 syn/power_units.py $$layout.v $(POWER_BUILD)/routed_$${unit}_$${scene}_instances.txt pav_$$unit \
	    $(POWER_BUILD)/routed_$${unit}_$$scene.txt > /dev/null || exit 1; \
	  grep "^pav_$$unit " $(POWER_BUILD)/routed_$${unit}_$$scene.txt | sed "s/^/$$scene /" \
	    || { echo "FAIL power-routed: no total of $$unit"; exit 1; }; \
	done; done

power: $(addprefix power-,$(POWER_SCENES)) power-default
	@echo "PASS power ($(POWER_SCENES) and default activity)"
