rtl/common/alb_rr_arb.v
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
dv/checkers/alb_chk_pkg.sv
dv/checkers/alb_walk_engine_chk.sv
dv/checkers/alb_chk_pick_chk.sv
dv/checkers/alb_pick_bound_chk.sv
dv/checkers/alb_walk_record_chk.sv
dv/unit/walk_engine/tb_walk_engine.sv
dv/checkers/alb_walk_engine_bind.sv
dv/checkers/alb_chk_pick_bind.sv
dv/checkers/alb_pick_bound_bind.sv
dv/checkers/alb_walk_record_bind.sv
