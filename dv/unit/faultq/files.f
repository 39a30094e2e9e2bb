+incdir+rtl/include
rtl/alb_faultq.v
dv/checkers/alb_chk_pkg.sv
dv/checkers/alb_faultq_chk.sv
dv/unit/faultq/tb_faultq.sv
dv/checkers/alb_faultq_bind.sv
