-F ../../../rtl/common/common.f
-F ../../../rtl/re/pixel/pixel.f
../../checkers/lv_common_chk.sv
../../checkers/lv_pixel_chk.sv
../../coverage/lv_cover_points.sv
tb_writeback_bounds.sv
