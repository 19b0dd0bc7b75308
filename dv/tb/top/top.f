+incdir+../../../rtl/include
tb_axil_master.sv
tb_axi_dram.sv
tb_layout_pkg.sv
tb_fence_mon.sv
tb_wr_hold.sv
tb_write_once.sv
tb_fill_mon.sv
tb_top.sv
-F ../../checkers/checkers.f
