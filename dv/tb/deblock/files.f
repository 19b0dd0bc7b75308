-F ../../../rtl/common/common.f
-F ../../../rtl/re/pixel/pixel.f
../../checkers/lv_pixel_chk.sv
tb_deblock.sv
