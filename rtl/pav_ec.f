rtl/ec/pav_ec_pkg.sv
rtl/ec/pav_ec_cabac_bin_pkg.sv
rtl/ec/pav_ec_coeff_token_tab.sv
rtl/ec/pav_ec_total_zeros_tab.sv
rtl/ec/pav_ec_run_before_tab.sv
rtl/ec/pav_ec_cbp_tab.sv
rtl/ec/pav_ec_synbuf.sv
rtl/ec/pav_ec_nc.sv
rtl/ec/pav_ec_mbseq.sv
rtl/ec/pav_ec_hdr.sv
rtl/ec/pav_ec_walk.sv
rtl/ec/pav_ec_emit.sv
rtl/ec/pav_ec_pack.sv
rtl/ec/pav_ec_hdr_bits.sv
rtl/ec/pav_ec_epb.sv
rtl/ec/pav_ec_bsw.sv
rtl/ec/pav_ec_cabac_range_tab.sv
rtl/ec/pav_ec_cabac_init_tab.sv
rtl/ec/pav_ec_cabac_ctx.sv
rtl/ec/pav_ec_cabac_arith.sv
rtl/ec/pav_ec_cabac_out.sv
rtl/ec/pav_ec_cabac.sv
rtl/ec/pav_ec_cabac_bin_nbr.sv
rtl/ec/pav_ec_cabac_bin_hdr.sv
rtl/ec/pav_ec_cabac_bin_res.sv
rtl/ec/pav_ec_cabac_bin_emit.sv
rtl/ec/pav_ec_cabac_bin.sv
rtl/ec/pav_ec_cabac_end.sv
rtl/ec/pav_ec.sv
