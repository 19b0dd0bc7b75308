-F ../../rtl/lv_vdec_full.f
-F ../tb/top/top.f
tb_perf_probe.sv
tb_perf_intra.sv
tb_perf_fetch.sv
tb_perf.sv
