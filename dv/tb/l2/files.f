-F ../../../rtl/common/common.f
+incdir+../../../rtl/include
../../../rtl/top/lv_l2_bank.v
../../../rtl/top/lv_l2_port.v
../../../rtl/top/lv_l2.v
tb_l2.sv
../../checkers/lv_l2_chk.sv
