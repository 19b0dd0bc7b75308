+incdir+../../include
lv_inter_luma.v
lv_inter_chroma.v
lv_inter.v
lv_engine.v
