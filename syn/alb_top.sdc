# Alberta-PTW timing constraints, ASAP7 units (ps)

set clk_period 3000
set in_max 900
set in_min 50
set out_max 900
set out_min 50

create_clock -name clk -period $clk_period [get_ports clk]
# Keep jitter out of the hold margin, since a hold check launches and captures on the same edge
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Bound every port but the clock with a minimum and a maximum delay
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $in_max -clock clk $inputs
set_input_delay -min $in_min -clock clk $inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# Leave the reset untimed until placement has buffered it. The layout takes
# this exception back before the clock tree is built.
set_false_path -from [get_ports rst_n]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]
