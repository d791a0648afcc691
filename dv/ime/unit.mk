# -----------------------------------------------------------------------------
# unit.mk
# Integer motion estimation unit test
# -----------------------------------------------------------------------------
IME_BUILD := $(BUILD)/ime
IME_MODEL := $(filter-out dv/model/test_% dv/model/pav_model_cli.cpp,$(wildcard dv/model/*.cpp))
IME_FILES := -f $(RTL)/pav_common.f -f $(RTL)/pav_ime.f dv/common/pav_win_profile_pkg.sv \
  dv/ime/pav_ime_tb.sv dv/ime/pav_ime_ref.cpp $(IME_MODEL) -CFLAGS -I$(CURDIR)/dv/model
IME_RUN   := +verilator+rand+reset+2 +verilator+seed+1

.PHONY: test-ime
test-ime:
	@mkdir -p $(IME_BUILD)
	$(VERILATOR) $(VFLAGS_TB) --top-module pav_ime_tb -GSEARCH_RANGE_X=64 -Mdir $(IME_BUILD)/r64 $(IME_FILES)
	$(IME_BUILD)/r64/Vpav_ime_tb $(IME_RUN)
	$(VERILATOR) $(VFLAGS_TB) --top-module pav_ime_tb -GSEARCH_RANGE_X=32 -Mdir $(IME_BUILD)/r32 $(IME_FILES)
	$(IME_BUILD)/r32/Vpav_ime_tb $(IME_RUN)
