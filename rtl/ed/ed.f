-F ../common/common.f
+incdir+../include
lv_ed.v
