+incdir+../../../rtl/include
+incdir+../../../rtl/ed/cabac
+incdir+../entropy_common
-F ../../../rtl/common/common.f
-F ../../../rtl/ed/cabac/cabac.f
../../checkers/lv_cabac_chk.sv
tb_cabac.sv
