rtl/common/alb_rr_arb.v
rtl/macro_models/alb_macro_model_1r1w.v
rtl/macro_models/fakeregfile_32x46.v
rtl/macro_models/fakeregfile_64x64.v
rtl/macro_models/fakeregfile_128x64.v
rtl/common/alb_ram_rf_tile.v
rtl/common/alb_ram_1r1w.v
rtl/alb_lb_match.v
rtl/alb_lb_read.v
rtl/alb_line_buf.v
dv/checkers/alb_chk_pkg.sv
dv/checkers/alb_line_buf_chk.sv
dv/checkers/alb_lb_beat_chk.sv
dv/unit/line_buf/tb_line_buf.sv
dv/checkers/alb_line_buf_bind.sv
dv/checkers/alb_lb_beat_bind.sv
