+incdir+../../../rtl/include
-F ../../../rtl/lv_vdec_full.f
-F ../../checkers/checkers.f
../top/tb_axil_master.sv
tb_regs.sv
