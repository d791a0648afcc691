rtl/pav_pkg.sv
rtl/if/pav_axi_rd_if.sv
rtl/if/pav_axi_wr_if.sv
rtl/if/pav_dec_rd_if.sv
rtl/if/pav_decision_if.sv
rtl/if/pav_err_if.sv
rtl/if/pav_frame_if.sv
rtl/if/pav_ime_out_if.sv
rtl/if/pav_line_rd_if.sv
rtl/if/pav_mode_rd_if.sv
rtl/if/pav_pred_if.sv
rtl/if/pav_progress_if.sv
rtl/if/pav_rc_if.sv
rtl/if/pav_recon_if.sv
rtl/if/pav_ring_if.sv
rtl/if/pav_s2_out_if.sv
rtl/if/pav_skip_if.sv
rtl/if/pav_src_rd_if.sv
rtl/if/pav_stage_if.sv
rtl/if/pav_syntax_if.sv
rtl/if/pav_verdict_if.sv
rtl/if/pav_win_rd_if.sv
rtl/lib/pav_clk_gate.sv
rtl/lib/pav_fifo.sv
rtl/lib/pav_ram_sp_macro.sv
rtl/lib/pav_ram_tp_macro.sv
rtl/lib/pav_ram_sp.sv
rtl/lib/pav_ram_tp.sv
