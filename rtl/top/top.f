+incdir+../include
lv_regs_perf.v
lv_regs_ctx.v
lv_regs.v
lv_sched_size.v
lv_sched_desc.v
lv_sched_admit.v
lv_sched_status.v
lv_sched_table.v
lv_sched_ed.v
lv_sched.v
lv_ring_release.v
lv_axi_fabric.v
lv_l2_bank.v
lv_l2_port.v
lv_l2.v
lv_vdec_core.v
lv_vdec_full.v
lv_vdec_edge.v
