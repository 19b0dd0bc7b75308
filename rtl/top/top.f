+incdir+../include
lv_regs.v
lv_sched_admit.v
lv_sched_status.v
lv_sched.v
lv_ring_release.v
lv_axi_fabric.v
lv_ref_merge.v
lv_vdec_core.v
lv_vdec_full.v
lv_vdec_edge.v
