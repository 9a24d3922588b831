rtl/kyl_pkg.sv
rtl/kyl_hard_pkg.sv
rtl/kyl_job_pkg.sv
rtl/kyl_crc32_table.sv
rtl/kyl_ram_pkg.sv
rtl/kyl_fifo.sv
rtl/kyl_skid.sv
rtl/kyl_rx_slice.sv
rtl/kyl_rr_arb.sv
rtl/kyl_ram_1p.sv
rtl/kyl_ram_2p.sv
rtl/kyl_regs_counter.sv
rtl/kyl_regs_irq.sv
rtl/kyl_regs.sv
rtl/kyl_cfg_mgr.sv
rtl/kyl_profile_store.sv
rtl/kyl_job_state.sv
rtl/kyl_job_step.sv
rtl/kyl_job_source.sv
rtl/kyl_job_outq.sv
rtl/kyl_job_commit.sv
rtl/kyl_job_table.sv
rtl/kyl_sched_tree.sv
rtl/kyl_sched_elect.sv
rtl/kyl_sched_credit.sv
rtl/kyl_sched_ctrl.sv
rtl/kyl_sched_soft.sv
rtl/kyl_sched.sv
rtl/kyl_recovery_alloc.sv
rtl/kyl_recovery.sv
rtl/kyl_ingest.sv
rtl/kyl_sense_buf.sv
rtl/kyl_hard_loader.sv
rtl/kyl_hard_rotate.sv
rtl/kyl_hard_syndrome.sv
rtl/kyl_hard_engine.sv
rtl/kyl_hard_cache.sv
rtl/kyl_hard_cwbuf.sv
rtl/kyl_hard_core.sv
rtl/kyl_llr_gen_queue.sv
rtl/kyl_llr_gen_lanes.sv
rtl/kyl_llr_gen.sv
rtl/kyl_soft_pkg.sv
rtl/kyl_soft_rotate.sv
rtl/kyl_soft_cache.sv
rtl/kyl_soft_issue.sv
rtl/kyl_soft_post.sv
rtl/kyl_soft_check.sv
rtl/kyl_soft_qbuf.sv
rtl/kyl_soft_update.sv
rtl/kyl_soft_unload.sv
rtl/kyl_soft_ctx.sv
rtl/kyl_soft_core.sv
rtl/kyl_out_arb.sv
rtl/kyl_crc32.sv
rtl/kyl_post_check.sv
rtl/kyl_dma.sv
rtl/kyl_cpl.sv
rtl/kyl_track_update.sv
rtl/kyl_track.sv
rtl/kyl_top.sv
