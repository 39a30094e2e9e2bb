rtl/common/alb_rr_arb.v
rtl/common/alb_fifo.v
rtl/alb_ax_amo.v
rtl/alb_ax_write.v
rtl/alb_axi_master.v
dv/checkers/alb_chk_pkg.sv
dv/checkers/alb_axi_master_chk.sv
dv/checkers/alb_fifo_chk.sv
dv/unit/axi_master/tb_axi_master.sv
dv/checkers/alb_axi_master_bind.sv
dv/checkers/alb_fifo_bind.sv
