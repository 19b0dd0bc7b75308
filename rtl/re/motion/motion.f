+incdir+../../include
-F ../pixel/pixel.f
lv_inter_luma.v
lv_inter_chroma.v
lv_inter_weight.v
lv_inter_rows.v
lv_inter.v
lv_mvd_pred.v
lv_mvd_out.v
lv_mvd_dsf.v
lv_mvd_tables.v
lv_mvd_weight.v
lv_mvd_direct.v
lv_mvd_col.v
lv_mvd_nbr.v
lv_mvd_part.v
lv_mvd_emit.v
lv_mvd.v
lv_ref_asm.v
lv_ref_l1.v
lv_ref_lane.v
lv_ref_fetch.v
lv_ref_ids.v
lv_ref_order.v
lv_rec_check.v
lv_rec_hdr.v
lv_rec_buf.v
lv_rec_ring.v
lv_rec_unpack.v
lv_rec_emit.v
lv_rec_walk.v
lv_rec_mbpos.v
lv_rec_job.v
lv_rec_rd.v
lv_deep_fifo.v
lv_engine_rows.v
lv_engine.v
