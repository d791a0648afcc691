rtl/tq/pav_tq_pkg.sv
rtl/tq/pav_tq_fwd4x4.sv
rtl/tq/pav_tq_inv4x4.sv
rtl/tq/pav_tq_hadamard4.sv
rtl/tq/pav_tq_hadamard2.sv
rtl/tq/pav_tq_quant.sv
rtl/tq/pav_tq_dequant.sv
rtl/tq/pav_tq_pred_luma.sv
rtl/tq/pav_tq_pred_chroma.sv
rtl/tq/pav_tq_words.sv
rtl/tq/pav_tq_datapath.sv
rtl/tq/pav_tq_line.sv
rtl/tq/pav_tq_block_bits.sv
rtl/tq/pav_tq_cabac_bits.sv
rtl/tq/pav_tq_length.sv
rtl/tq/pav_tq_intra.sv
rtl/tq/pav_tq_intra4.sv
rtl/tq/pav_tq_modes.sv
rtl/tq/pav_tq_record.sv
rtl/tq/pav_tq_seq.sv
rtl/tq/pav_tq.sv
rtl/tq/pav_tq_chk.sv
