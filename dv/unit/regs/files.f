+incdir+rtl/include
rtl/alb_regs.v
dv/checkers/alb_chk_pkg.sv
dv/checkers/alb_regs_chk.sv
dv/unit/regs/tb_regs.sv
dv/checkers/alb_regs_bind.sv
