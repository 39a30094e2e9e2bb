[tasks]
walk_record
walk_record_groups

[options]
mode prove

[engines]
abc pdr

[script]
!sed -i -e 's/ALB_WALK_N = 16/ALB_WALK_N = 2/' -e 's/ALB_WALK_W = 4/ALB_WALK_W = 1/' -e 's/ALB_LINE_W = 50/ALB_LINE_W = 2/' alb_params.vh
!grep -c -e 'ALB_WALK_N = 2;' -e 'ALB_WALK_W = 1;' -e 'ALB_LINE_W = 2;' alb_params.vh | grep -qx 3
!sed -i -e 's/ALB_RP_W = 7/ALB_RP_W = 3/' alb_fields.vh
!grep -c -e 'ALB_RP_W = 3;' alb_fields.vh | grep -qx 1
walk_record: read_slang -I. --top alb_walk_record -G SLOT_N=4 -G SLOT_W=2 alb_walk_record.v alb_walk_record_prop.sv
walk_record_groups: read_slang -I. --top alb_walk_record -G SLOT_N=4 -G SLOT_W=2 -G TOP_MAX=0 alb_walk_record.v alb_walk_record_prop.sv
prep -top alb_walk_record

[files]
rtl/alb_walk_record.v
rtl/include/alb_params.vh
rtl/include/alb_fields.vh
dv/formal/alb_walk_record_prop.sv
