-F ../../../rtl/lv_vdec_full.f
-F ../top/top.f
tb_rc_copy_mon.sv
tb_top_rc_toggle.sv
