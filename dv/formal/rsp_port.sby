[tasks]
rsp_port
rsp_port_excess

[options]
rsp_port: mode prove
rsp_port: depth 4
rsp_port_excess: mode bmc
rsp_port_excess: depth 24

[engines]
smtbmc yices

[script]
rsp_port: read_slang -I. -D ALB_FORMAL_LEGAL_CLIENT=1 --top alb_rsp_port alb_rr_arb.v alb_rr_tree.v alb_rsp_port.v alb_rsp_port_prop.sv
rsp_port_excess: read_slang -I. -D ALB_FORMAL_LEGAL_CLIENT=0 --top alb_rsp_port alb_rr_arb.v alb_rr_tree.v alb_rsp_port.v alb_rsp_port_prop.sv
prep -top alb_rsp_port

[files]
rtl/common/alb_rr_arb.v
rtl/alb_rr_tree.v
rtl/alb_rsp_port.v
rtl/include/alb_params.vh
rtl/include/alb_fields.vh
dv/formal/alb_rsp_port_prop.sv
