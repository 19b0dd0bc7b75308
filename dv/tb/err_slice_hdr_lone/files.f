-F ../../../rtl/lv_vdec_full.f
-F ../top/top.f
tb_err_slice_hdr_lone.sv
