-F ../../../rtl/common/common.f
+incdir+../../../rtl/include
../../../rtl/top/lv_l2_bank.v
../../../rtl/top/lv_l2_port.v
../../../rtl/top/lv_l2.v
../../checkers/lv_l2_chk.sv
../../checkers/lv_common_chk.sv
tb_l2_uncached.sv
