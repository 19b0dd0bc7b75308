+incdir+../../include
lv_engine.v
