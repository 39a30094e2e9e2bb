[tasks]
sd_queue

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I. --top alb_sd_queue alb_sd_queue.v alb_sd_queue_prop.sv
prep -top alb_sd_queue

[files]
rtl/alb_sd_queue.v
rtl/include/alb_params.vh
rtl/include/alb_fields.vh
dv/formal/alb_sd_queue_prop.sv
