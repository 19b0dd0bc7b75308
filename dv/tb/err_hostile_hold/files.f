-F ../../../rtl/lv_vdec_full.f
-F ../top/top.f
tb_err_hostile_hold.sv
tb_ring_wait_mon.sv
