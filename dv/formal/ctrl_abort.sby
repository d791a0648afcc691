[options]
mode prove
depth 14

[engines]
abc pdr

[script]
read_slang --top pav_ctrl_formal pav_pkg.sv pav_frame_if.sv pav_progress_if.sv pav_stage_if.sv pav_err_if.sv pav_ring_if.sv pav_rc_if.sv pav_fifo.sv pav_ctrl_mb_counter.sv pav_ctrl_pipe.sv pav_ctrl_seq.sv pav_ctrl_regs.sv pav_ctrl.sv pav_ctrl_formal.sv pav_ctrl_abort_prop.sv
prep -top pav_ctrl_formal

[files]
../../rtl/pav_pkg.sv
../../rtl/if/pav_frame_if.sv
../../rtl/if/pav_progress_if.sv
../../rtl/if/pav_stage_if.sv
../../rtl/if/pav_err_if.sv
../../rtl/if/pav_ring_if.sv
../../rtl/if/pav_rc_if.sv
../../rtl/lib/pav_fifo.sv
../../rtl/ctrl/pav_ctrl_mb_counter.sv
../../rtl/ctrl/pav_ctrl_pipe.sv
../../rtl/ctrl/pav_ctrl_seq.sv
../../rtl/ctrl/pav_ctrl_regs.sv
../../rtl/ctrl/pav_ctrl.sv
pav_ctrl_formal.sv
pav_ctrl_abort_prop.sv
