ith_pkg.sv
ith_dwt_pkg.sv
ith_ram_1p.sv
ith_ram_1r1w.sv
ith_fifo.sv
ith_fifo_ram.sv
ith_reset_sync.sv
ith_csr_pkg.sv
ith_ingest_pkg.sv
ith_specdwt_pkg.sv
ith_bpc_pkg.sv
ith_mqc_pkg.sv
ith_pack_pkg.sv
ith_jobq_pkg.sv
ith_rda_pkg.sv
ith_sched_pkg.sv
ith_treeprep_pkg.sv
ith_csr_axil.sv
ith_csr_layout.sv
ith_csr_ctx.sv
ith_csr_errlog.sv
ith_csr_queue.sv
ith_csr_stats.sv
ith_csr.sv
ith_sched_mul.sv
ith_sched_share.sv
ith_sched_pick.sv
ith_sched_ring.sv
ith_sched_drain.sv
ith_sched_seg.sv
ith_sched_estimate.sv
ith_sched_dispatch.sv
ith_sched_room.sv
ith_sched.sv
ith_ingest_arb.sv
ith_ingest_errq.sv
ith_ingest_stats.sv
ith_ingest_frame.sv
ith_ingest_port.sv
ith_ingest_merge.sv
ith_ingest_stage_wr.sv
ith_ingest_stage_rd.sv
ith_ingest.sv
ith_lift_step.sv
ith_specdwt_step.sv
ith_specdwt_level.sv
ith_specdwt_store.sv
ith_specdwt.sv
ith_hdwt_pkg.sv
ith_hdwt_step.sv
ith_hdwt_lift.sv
ith_hdwt_drain.sv
ith_hdwt_strip.sv
ith_hdwt.sv
ith_delay.sv
ith_vdwt_ll_queue.sv
ith_vdwt_v1.sv
ith_vdwt_v23.sv
ith_vdwt_write.sv
ith_vdwt_read.sv
ith_vdwt_share.sv
ith_vdwt.sv
ith_mem_window.sv
ith_mem_front.sv
ith_mem_arb.sv
ith_mem_addr.sv
ith_mem_rd.sv
ith_mem_wr.sv
ith_mem.sv
ith_treeprep_issue.sv
ith_treeprep_map.sv
ith_treeprep.sv
ith_bpc_arb.sv
ith_bpc_walk.sv
ith_bpc_emit.sv
ith_bpc_dist.sv
ith_bpc_classes.sv
ith_bpc_report.sv
ith_bpc_store.sv
ith_bpc_banks.sv
ith_bpc_burst.sv
ith_bpc_close.sv
ith_bpc_rate.sv
ith_bpc_lane.sv
ith_bpc.sv
ith_mqc_table.sv
ith_mqc_interval.sv
ith_mqc_byte.sv
ith_mqc_digits.sv
ith_mqc_cut.sv
ith_mqc_walk.sv
ith_mqc.sv
ith_rda_hull.sv
ith_rda_fin.sv
ith_rda_hist.sv
ith_rda_write.sv
ith_rda_fetch.sv
ith_rda_walk.sv
ith_rda.sv
ith_pack_setup.sv
ith_pack_lengths.sv
ith_pack_walk.sv
ith_pack_fetch.sv
ith_pack_table.sv
ith_pack_bits.sv
ith_pack_keep.sv
ith_pack_plan.sv
ith_pack_align.sv
ith_pack_ring.sv
ith_pack_read.sv
ith_pack_stream.sv
ith_pack.sv
ith_jobq_fetch.sv
ith_jobq_source.sv
ith_jobq_record.sv
ith_jobq_queue.sv
ith_jobq.sv
ith_core.sv
