[tasks]
snoop

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -I. --top alb_snoop alb_snoop.v alb_snoop_prop.sv
prep -top alb_snoop

[files]
rtl/alb_snoop.v
rtl/include/alb_params.vh
rtl/include/alb_fields.vh
dv/formal/alb_snoop_prop.sv
