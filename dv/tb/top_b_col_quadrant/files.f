-F ../../../rtl/lv_vdec_full.f
-F ../top/top.f
tb_top_b_col_quadrant.sv
