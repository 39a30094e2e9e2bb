rtl/common/alb_rr_arb.v
rtl/common/alb_wrr_arb.v
rtl/alb_intake.v
dv/checkers/alb_chk_pkg.sv
dv/checkers/alb_intake_chk.sv
dv/checkers/alb_wrr_arb_chk.sv
dv/unit/intake/tb_intake.sv
dv/checkers/alb_intake_bind.sv
dv/checkers/alb_wrr_arb_bind.sv
