# -----------------------------------------------------------------------------
# unit.mk
# Search window cache unit test
# -----------------------------------------------------------------------------

WCACHE_SOURCES := -f $(RTL)/pav_common.f -f $(RTL)/pav_sram_models.f -f $(RTL)/pav_wcache.f \
  $(RTL)/wcache/pav_wcache_chk.sv dv/common/pav_axi_mem_pkg.sv dv/common/pav_axi_mem_bfm.sv \
  dv/common/pav_win_profile_pkg.sv dv/wcache/pav_wcache_tb_pkg.sv dv/wcache/pav_wcache_tb_arb.sv dv/wcache/pav_wcache_tb.sv \
  dv/common/pav_axi_mem.cpp dv/common/pav_axi_mem_dpi.cpp

# Search range, data width and seed of each run, as the shipped builds
WCACHE_RUNS := 64_128_1 32_64_2 64_64_3

.PHONY: test-wcache
test-wcache:
	@set -e; for run in $(WCACHE_RUNS); do \
	  set -- $$(echo $$run | tr _ ' '); dir=$(BUILD)/wcache/$$1_$$2; mkdir -p $$dir; \
	  $(VERILATOR) $(VFLAGS_TB) --top-module pav_wcache_tb -GSEARCH_RANGE_X=$$1 \
	    -GDATA_W=$$2 -Mdir $$dir $(WCACHE_SOURCES) > $$dir.log 2>&1 || { cat $$dir.log; exit 1; }; \
	  $$dir/Vpav_wcache_tb +verilator+rand+reset+2 +verilator+seed+$$3 +seed=$$3; \
	done
