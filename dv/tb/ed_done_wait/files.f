+incdir+../../../rtl/include
-F ../../../rtl/common/common.f
-F ../../../rtl/ed/ed.f
../../checkers/lv_common_chk.sv
../../checkers/lv_ed_chk.sv
../../checkers/lv_cabac_chk.sv
../../checkers/lv_cavlc_chk.sv
tb_ed_done_wait.sv
