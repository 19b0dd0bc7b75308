-F ../common/common.f
+incdir+../include
lv_expgolomb.v
lv_bsr.v
lv_ed.v
