rtl/alb_hash_fold.v
rtl/alb_hash_step.v
dv/unit/hash_step/tb_hash_step.sv
