rtl/common/alb_rr_arb.v
rtl/alb_rr_tree.v
rtl/alb_rsp_port.v
rtl/alb_pb_dispatch.v
rtl/alb_pb_entries.v
rtl/alb_pb_stall.v
rtl/alb_pending.v
dv/checkers/alb_chk_pkg.sv
dv/checkers/alb_pending_chk.sv
dv/checkers/alb_rr_tree_chk.sv
dv/checkers/alb_rsp_port_chk.sv
dv/unit/mut_pending/tb_mut_pending.sv
dv/checkers/alb_pending_bind.sv
dv/checkers/alb_rr_tree_bind.sv
dv/checkers/alb_rsp_port_bind.sv
