[tasks]
fifo_d4
fifo_d3

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
fifo_d4: read_slang -G WIDTH=8 -G DEPTH=4 -G DEPTH_W=2 --top alb_fifo alb_fifo.v alb_fifo_prop.sv
fifo_d3: read_slang -G WIDTH=8 -G DEPTH=3 -G DEPTH_W=2 --top alb_fifo alb_fifo.v alb_fifo_prop.sv
prep -top alb_fifo

[files]
rtl/common/alb_fifo.v
dv/formal/alb_fifo_prop.sv
