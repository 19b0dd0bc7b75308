-F ../../../rtl/lv_vdec_full.f
-F ../top/top.f
tb_err_abort_fill_held.sv
