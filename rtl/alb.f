rtl/common/alb_fifo.v
rtl/common/alb_rr_arb.v
rtl/common/alb_wrr_arb.v
rtl/common/alb_ram_sp_tile.v
rtl/common/alb_ram_rf_tile.v
rtl/common/alb_ram_1p.v
rtl/common/alb_ram_1r1w.v
rtl/common/alb_ram_1r1w_lanes.v
rtl/alb_rr_tree.v
rtl/alb_regs.v
rtl/alb_intake.v
rtl/alb_rsp_port.v
rtl/alb_pb_dispatch.v
rtl/alb_pb_entries.v
rtl/alb_pending.v
rtl/alb_faultq.v
rtl/alb_ctx_cache.v
rtl/alb_wc_entry.v
rtl/alb_wc_pins.v
rtl/alb_wc_lookup.v
rtl/alb_wc_fill.v
rtl/alb_walk_cache.v
rtl/alb_radix_step.v
rtl/alb_hash_fold.v
rtl/alb_hash_step.v
rtl/alb_hash_ctx.v
rtl/alb_walk_record.v
rtl/alb_walk_links.v
rtl/alb_walk_restart.v
rtl/alb_walk_state.v
rtl/alb_walk_req.v
rtl/alb_walk_ctx.v
rtl/alb_walk_bank.v
rtl/alb_walk_check.v
rtl/alb_walk_hash.v
rtl/alb_walk_issue.v
rtl/alb_walk_amo.v
rtl/alb_walk_result.v
rtl/alb_walk_fill.v
rtl/alb_walk_engine.v
rtl/alb_lb_match.v
rtl/alb_line_buf.v
rtl/alb_snoop.v
rtl/alb_ax_amo.v
rtl/alb_ax_write.v
rtl/alb_axi_master.v
rtl/alb_sd_queue.v
rtl/alb_cmdq.v
rtl/alb_top.v
