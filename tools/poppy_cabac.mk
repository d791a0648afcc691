# -----------------------------------------------------------------------------
# poppy_cabac.mk
# CABAC coder testbench in the four-state simulator
# -----------------------------------------------------------------------------

# The coder runs in two states from drawn values, as in tools.mk, so a read
# past the end of a vector takes a drawn value where Verilator reads 0
SIM4_ec-cabac_TOP  := pav_ec_cabac_tb
SIM4_ec-cabac_DUT  := pav_ec_cabac
SIM4_ec-cabac_ARGS  = -I dv/model -I $(SIM4_BUILD)/ec-cabac $(CABAC_RTL) dv/ec/pav_ec_cabac_tb.sv \
                      $(filter-out -CFLAGS -I%,$(CABAC_CPP))

.PHONY: test-4state-ec-cabac

test-4state-ec-cabac:
	@mkdir -p $(SIM4_BUILD)/ec-cabac
	@python3 rtl/ec/pav_ec_cabac_tab_gen.py $(SIM4_BUILD)/ec-cabac/pav_ec_cabac_tables.h
	@POPPY=$(POPPY) sh tools/poppy_verdict.sh ec-cabac $(SIM4_BUILD)/ec-cabac $(SIM4_SEED) \
	  "$(if $(filter random,$(SIM4_START)),$(SIM4_ec-cabac_DUT))" \
	  $(SIM4_FLAGS) --top $(SIM4_ec-cabac_TOP) $(SIM4_ec-cabac_ARGS)
