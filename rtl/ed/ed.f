-F ../common/common.f
+incdir+../include
lv_expgolomb.v
lv_bsr.v
lv_rec_wr.v
lv_ed.v
