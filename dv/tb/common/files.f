-F ../../../rtl/common/common.f
../../checkers/lv_common_chk.sv
tb_common.sv
