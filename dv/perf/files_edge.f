+define+LV_TB_EDGE
+define+LV_PERF_ONE_RE
-F ../../rtl/lv_vdec_edge.f
-F ../tb/top/top.f
tb_perf_probe.sv
tb_perf_intra.sv
tb_perf_fetch.sv
tb_perf.sv
