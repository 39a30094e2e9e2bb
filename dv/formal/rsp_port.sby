[tasks]
rsp_port

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -I. --top alb_rsp_port alb_rr_arb.v alb_rr_tree.v alb_rsp_port.v alb_rsp_port_prop.sv
prep -top alb_rsp_port

[files]
rtl/common/alb_rr_arb.v
rtl/alb_rr_tree.v
rtl/alb_rsp_port.v
rtl/include/alb_params.vh
rtl/include/alb_fields.vh
dv/formal/alb_rsp_port_prop.sv
