+incdir+../../include
lv_iqit.v
lv_intra.v
lv_deblock.v
lv_writeback.v
