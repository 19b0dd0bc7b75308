-F ../../../rtl/lv_vdec_full.f
-F ../top/top.f
tb_err_wd_zero_small.sv
