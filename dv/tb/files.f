+incdir+rtl/include
+incdir+dv/tb
-f rtl/macro_models/macro_models.f
dv/checkers/alb_chk_pkg.sv
dv/tb/tb_defs.sv
dv/tb/tb_pkg.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_clients.sv
dv/tb/tb_snoop_agent.sv
dv/tb/tb.sv
dv/checkers/alb_axi_master_chk.sv
dv/checkers/alb_beat_id_chk.sv
dv/checkers/alb_chk_pick_chk.sv
dv/checkers/alb_cmdq_chk.sv
dv/checkers/alb_ctx_cache_chk.sv
dv/checkers/alb_faultq_chk.sv
dv/checkers/alb_fifo_chk.sv
dv/checkers/alb_intake_chk.sv
dv/checkers/alb_lb_beat_chk.sv
dv/checkers/alb_line_buf_chk.sv
dv/checkers/alb_pending_chk.sv
dv/checkers/alb_pick_bound_chk.sv
dv/checkers/alb_regs_chk.sv
dv/checkers/alb_rr_tree_chk.sv
dv/checkers/alb_rsp_port_chk.sv
dv/checkers/alb_sd_queue_chk.sv
dv/checkers/alb_snoop_chk.sv
dv/checkers/alb_snoop_wc_chk.sv
dv/checkers/alb_walk_cache_chk.sv
dv/checkers/alb_walk_engine_chk.sv
dv/checkers/alb_walk_record_chk.sv
dv/checkers/alb_wrr_arb_chk.sv
dv/checkers/alb_axi_master_bind.sv
dv/checkers/alb_beat_id_bind.sv
dv/checkers/alb_chk_pick_bind.sv
dv/checkers/alb_cmdq_bind.sv
dv/checkers/alb_ctx_cache_bind.sv
dv/checkers/alb_faultq_bind.sv
dv/checkers/alb_fifo_bind.sv
dv/checkers/alb_intake_bind.sv
dv/checkers/alb_lb_beat_bind.sv
dv/checkers/alb_line_buf_bind.sv
dv/checkers/alb_pending_bind.sv
dv/checkers/alb_pick_bound_bind.sv
dv/checkers/alb_regs_bind.sv
dv/checkers/alb_rr_tree_bind.sv
dv/checkers/alb_rsp_port_bind.sv
dv/checkers/alb_sd_queue_bind.sv
dv/checkers/alb_snoop_bind.sv
dv/checkers/alb_snoop_wc_bind.sv
dv/checkers/alb_walk_cache_bind.sv
dv/checkers/alb_walk_engine_bind.sv
dv/checkers/alb_walk_record_bind.sv
dv/checkers/alb_wrr_arb_bind.sv
