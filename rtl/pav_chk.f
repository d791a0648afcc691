rtl/lib/pav_fifo_chk.sv
rtl/lib/pav_clk_gate_chk.sv
rtl/axi/pav_axi_chk.sv
rtl/axi/pav_axi_rd_chk.sv
rtl/md/pav_md_chk.sv
rtl/ec/pav_ec_chk.sv
rtl/ec/pav_ec_cabac_chk.sv
rtl/ec/pav_ec_cabac_bin_chk.sv
rtl/wcache/pav_wcache_chk.sv
rtl/rc/pav_rc_chk.sv
