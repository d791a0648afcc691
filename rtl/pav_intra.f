rtl/intra/pav_intra_pkg.sv
rtl/intra/pav_intra_params.sv
rtl/intra/pav_intra_pred.sv
rtl/intra/pav_intra_satd.sv
rtl/intra/pav_intra_score.sv
rtl/intra/pav_intra4_mode.sv
rtl/intra/pav_intra4_recon.sv
rtl/intra/pav_intra4.sv
rtl/intra/pav_intra.sv
rtl/intra/pav_intra_chk.sv
rtl/intra/pav_intra4_chk.sv
