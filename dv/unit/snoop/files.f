rtl/alb_snoop.v
dv/checkers/alb_chk_pkg.sv
dv/checkers/alb_snoop_chk.sv
dv/unit/snoop/tb_snoop.sv
