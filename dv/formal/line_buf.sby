[tasks]
line_buf

[options]
mode prove

[engines]
abc pdr

[script]
!sed -i -e 's/ALB_WALK_N = 16/ALB_WALK_N = 2/' -e 's/ALB_WALK_W = 4/ALB_WALK_W = 1/' -e 's/ALB_PA_W = 56/ALB_PA_W = 8/' -e 's/ALB_LINE_W = 50/ALB_LINE_W = 2/' -e 's/ALB_LB_N = 32/ALB_LB_N = 4/' -e 's/ALB_LB_W = 5/ALB_LB_W = 2/' -e 's/ALB_RD_IDS = 32/ALB_RD_IDS = 16/' -e 's/ALB_RD_TAG_W = 5/ALB_RD_TAG_W = 4/' alb_params.vh
!grep -c -e 'ALB_WALK_N = 2;' -e 'ALB_WALK_W = 1;' -e 'ALB_PA_W = 8;' -e 'ALB_LINE_W = 2;' -e 'ALB_LB_N = 4;' -e 'ALB_LB_W = 2;' -e 'ALB_RD_IDS = 16;' -e 'ALB_RD_TAG_W = 4;' alb_params.vh | grep -qx 8
read_slang -I. --top alb_line_buf alb_rr_arb.v alb_ram_1r1w.v alb_lb_match.v alb_lb_read.v alb_line_buf.v alb_line_buf_prop.sv
prep -top alb_line_buf

[files]
rtl/common/alb_rr_arb.v
rtl/common/alb_ram_1r1w.v
rtl/alb_lb_match.v
rtl/alb_lb_read.v
rtl/alb_line_buf.v
rtl/include/alb_params.vh
rtl/include/alb_fields.vh
dv/formal/alb_line_buf_prop.sv
