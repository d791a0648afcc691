-f rtl/pav_common.f
-f rtl/pav_ctrl.f
-f rtl/pav_axi.f
-f rtl/pav_wcache.f
-f rtl/pav_ime.f
-f rtl/pav_fme.f
-f rtl/pav_intra.f
-f rtl/pav_md.f
-f rtl/pav_mc.f
-f rtl/pav_dbk.f
-f rtl/pav_ec.f
-f rtl/pav_tq.f
-f rtl/pav_rc.f
rtl/top/pav_top.sv
