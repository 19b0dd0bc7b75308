-F ../../../rtl/common/common.f
-F ../../../rtl/re/pixel/pixel.f
../../checkers/lv_common_chk.sv
tb_rc_comp_idle.sv
