rtl/rc/pav_rc_pkg.sv
rtl/rc/pav_rc_mul.sv
rtl/rc/pav_rc_div.sv
rtl/rc/pav_rc_history.sv
rtl/rc/pav_rc_frame.sv
rtl/rc/pav_rc_limit.sv
rtl/rc/pav_rc_mb.sv
rtl/rc/pav_rc.sv
