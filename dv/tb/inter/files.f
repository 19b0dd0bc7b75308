-F ../../../rtl/common/common.f
-F ../../../rtl/re/motion/motion.f
../../checkers/lv_pixel_chk.sv
../../checkers/lv_motion_chk.sv
tb_inter.sv
