+incdir+../../../rtl/include
+incdir+../entropy_common
-F ../../../rtl/common/common.f
-F ../../../rtl/ed/cavlc/cavlc.f
../../checkers/lv_cavlc_chk.sv
tb_cavlc.sv
