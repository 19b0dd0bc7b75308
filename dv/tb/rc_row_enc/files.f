+incdir+../../../rtl/include
../../../rtl/re/pixel/lv_rc_rice_step.v
../../../rtl/re/pixel/lv_rc_row_enc.v
tb_rc_row_enc.sv
