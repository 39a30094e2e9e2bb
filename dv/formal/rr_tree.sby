[tasks]
rr_tree_8
rr_tree_16

[options]
mode prove

[engines]
abc pdr

[script]
rr_tree_8: read_slang -G N=8 -G N_W=3 -G GROUPS=2 -G GROUP_W=1 --top alb_rr_tree alb_rr_arb.v alb_rr_tree.v alb_rr_tree_prop.sv
rr_tree_16: read_slang -G N=16 -G N_W=4 -G GROUPS=4 -G GROUP_W=2 --top alb_rr_tree alb_rr_arb.v alb_rr_tree.v alb_rr_tree_prop.sv
prep -top alb_rr_tree

[files]
rtl/common/alb_rr_arb.v
rtl/alb_rr_tree.v
dv/formal/alb_rr_tree_prop.sv
