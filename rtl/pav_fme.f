rtl/fme/pav_fme_pkg.sv
rtl/fme/pav_fme_fetch.sv
rtl/fme/pav_fme_hadamard.sv
rtl/fme/pav_fme_datapath.sv
rtl/fme/pav_fme_interp.sv
rtl/fme/pav_fme_select.sv
rtl/fme/pav_fme.sv
rtl/fme/pav_fme_chk.sv
