[tasks]
enc
place
rice
row
row_reach
bmc

[options]
enc: mode prove
enc: depth 2
place: mode prove
place: depth 1
rice: mode prove
rice: depth 1
row: mode prove
row: depth 2
row_reach: mode cover
row_reach: depth 24
bmc: mode bmc
bmc: depth 23

[engines]
enc: abc pdr
place: abc pdr
rice: smtbmc yices
row: smtbmc bitwuzla
row_reach: smtbmc yices
bmc: smtbmc bitwuzla

[script]
enc: read_slang -I . -D LV_FORMAL_ENC --top lv_rc_row_formal lv_rc_row_formal.sv lv_rc_row_enc.v lv_rc_row_dec.v lv_rc_rice_step.v
bmc: read_slang -I . -D LV_FORMAL_BMC --top lv_rc_row_formal lv_rc_row_formal.sv lv_rc_row_enc.v lv_rc_row_dec.v lv_rc_rice_step.v
place: read_slang -I . -D LV_FORMAL_PLACE --top lv_rc_row_formal lv_rc_row_formal.sv lv_rc_row_enc.v lv_rc_row_dec.v lv_rc_rice_step.v
rice: read_slang -I . -D LV_FORMAL_RICE --top lv_rc_row_formal lv_rc_row_formal.sv lv_rc_row_enc.v lv_rc_row_dec.v lv_rc_rice_step.v
row: read_slang -I . -D LV_FORMAL_ROW --top lv_rc_row_formal lv_rc_row_formal.sv lv_rc_row_enc.v lv_rc_row_dec.v lv_rc_rice_step.v
row_reach: read_slang -I . -D LV_FORMAL_ROW --top lv_rc_row_formal lv_rc_row_formal.sv lv_rc_row_enc.v lv_rc_row_dec.v lv_rc_rice_step.v
prep -top lv_rc_row_formal
flatten
opt_clean

[files]
lv_rc_row_formal.sv
../../rtl/include/lv_defs.vh
../../rtl/re/pixel/lv_rc_row_enc.v
../../rtl/re/pixel/lv_rc_row_dec.v
../../rtl/re/pixel/lv_rc_rice_step.v
