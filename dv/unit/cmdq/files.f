+incdir+rtl/include
rtl/alb_regs.v
rtl/alb_sd_queue.v
rtl/alb_cmdq.v
dv/checkers/alb_chk_pkg.sv
dv/checkers/alb_cmdq_chk.sv
dv/checkers/alb_sd_queue_chk.sv
dv/unit/cmdq/tb_cmdq.sv
dv/checkers/alb_cmdq_bind.sv
dv/checkers/alb_sd_queue_bind.sv
