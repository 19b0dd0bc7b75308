+incdir+../../include
+incdir+.
lv_cavlc_expg.v
lv_cavlc_nbr.v
lv_cavlc_emit.v
lv_cavlc_resid.v
lv_cavlc_mb.v
lv_cavlc_pcm.v
lv_cavlc_ctrl.v
lv_cavlc.v
