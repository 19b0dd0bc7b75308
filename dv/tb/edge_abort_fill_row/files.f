+define+LV_TB_EDGE
-F ../../../rtl/lv_vdec_edge.f
-F ../top/top.f
tb_edge_abort_fill_row.sv
