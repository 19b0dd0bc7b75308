-F ../../../rtl/lv_vdec_full.f
-F ../top/top.f
../top/tb_desc_mon.sv
tb_top_desc_reuse.sv
