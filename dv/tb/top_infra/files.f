+incdir+../../../rtl/include
../top/tb_axil_master.sv
../top/tb_axi_dram.sv
tb_top_infra.sv
