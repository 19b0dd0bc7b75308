-F ../../../rtl/lv_vdec_full.f
-F ../top/top.f
-F ../../checkers/checkers.f
tb_chk_multi_ctx.sv
