[tasks]
wrr_arb_4

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G N=4 -G N_W=2 -G WEIGHT_W=2 --top alb_wrr_arb alb_rr_arb.v alb_wrr_arb.v alb_wrr_arb_prop.sv
prep -top alb_wrr_arb

[files]
rtl/common/alb_rr_arb.v
rtl/common/alb_wrr_arb.v
dv/formal/alb_wrr_arb_prop.sv
