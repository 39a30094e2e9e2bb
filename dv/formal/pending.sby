[tasks]
pending

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
!sed -i -e 's/ALB_NCLI = 16/ALB_NCLI = 4/' -e 's/ALB_CLI_W = 4/ALB_CLI_W = 2/' -e 's/ALB_PEND_N = 64/ALB_PEND_N = 8/' -e 's/ALB_PEND_W = 6/ALB_PEND_W = 3/' -e 's/ALB_WALK_N = 16/ALB_WALK_N = 4/' -e 's/ALB_WALK_W = 4/ALB_WALK_W = 2/' alb_params.vh
!grep -c -e 'ALB_NCLI = 4;' -e 'ALB_CLI_W = 2;' -e 'ALB_PEND_N = 8;' -e 'ALB_PEND_W = 3;' -e 'ALB_WALK_N = 4;' -e 'ALB_WALK_W = 2;' alb_params.vh | grep -qx 6
read_slang -I. --top alb_pending alb_rr_arb.v alb_rr_tree.v alb_rsp_port.v alb_pb_dispatch.v alb_pb_entries.v alb_pb_stall.v alb_pending.v alb_pending_prop.sv
prep -top alb_pending

[files]
rtl/common/alb_rr_arb.v
rtl/alb_rr_tree.v
rtl/alb_rsp_port.v
rtl/alb_pb_dispatch.v
rtl/alb_pb_entries.v
rtl/alb_pb_stall.v
rtl/alb_pending.v
rtl/include/alb_params.vh
rtl/include/alb_fields.vh
rtl/include/alb_regs.vh
dv/formal/alb_pending_prop.sv
