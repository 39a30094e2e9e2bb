[tasks]
intake

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -I. --top alb_intake alb_rr_arb.v alb_wrr_arb.v alb_intake.v alb_intake_prop.sv
prep -top alb_intake

[files]
rtl/common/alb_rr_arb.v
rtl/common/alb_wrr_arb.v
rtl/alb_intake.v
rtl/include/alb_params.vh
dv/formal/alb_intake_prop.sv
