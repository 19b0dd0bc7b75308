-F ../../../rtl/lv_vdec_full.f
-F ../top/top.f
tb_copy_check.sv
tb_err_campaign_sample.sv
../../checkers/lv_write_bounds_chk.sv
