rtl/common/alb_rr_arb.v
rtl/common/alb_ram_1r1w.v
rtl/alb_line_buf.v
dv/checkers/alb_line_buf_chk.sv
dv/unit/line_buf/tb_line_buf.sv
dv/checkers/alb_line_buf_bind.sv
