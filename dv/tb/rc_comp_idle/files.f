-F ../../../rtl/common/common.f
-F ../../../rtl/re/pixel/pixel.f
tb_rc_comp_idle.sv
