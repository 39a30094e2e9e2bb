[tasks]
intake
intake_4

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
intake_4: !sed -i -e 's/ALB_NCLI = 16/ALB_NCLI = 4/' -e 's/ALB_CLI_W = 4/ALB_CLI_W = 2/' -e 's/ALB_PEND_N = 64/ALB_PEND_N = 16/' -e 's/ALB_PEND_W = 6/ALB_PEND_W = 4/' alb_params.vh
intake_4: !grep -c -e 'ALB_NCLI = 4;' -e 'ALB_CLI_W = 2;' -e 'ALB_PEND_N = 16;' -e 'ALB_PEND_W = 4;' alb_params.vh | grep -qx 4
intake: read_slang -I. --top alb_intake alb_rr_arb.v alb_wrr_arb.v alb_intake.v alb_intake_prop.sv
intake_4: read_slang -I. -D ALB_PROP_SUMS --top alb_intake alb_rr_arb.v alb_wrr_arb.v alb_intake.v alb_intake_prop.sv
prep -top alb_intake

[files]
rtl/common/alb_rr_arb.v
rtl/common/alb_wrr_arb.v
rtl/alb_intake.v
rtl/include/alb_params.vh
dv/formal/alb_intake_prop.sv
