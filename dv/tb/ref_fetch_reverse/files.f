-F ../ref_fetch/files.f
tb_ref_fetch_reverse.sv
