# Alberta-PTW timing constraints, ASAP7 units (ps)

set clk_period 3000

# Port delays of the block and of each unit: input maximum and minimum, output
# maximum and minimum. A unit's maxima are the latest arrival at its inputs
# and the longest time that its outputs' loads take after them, on the worst
# cross-unit paths of the block's synthesis, rounded up to 10 ps. Where those
# paths give no figure, rest on fewer than 12 paths or stay below 900 ps, the
# block's 900 ps stays. A unit's minimum input delay stands for the clock
# latency of the flops that launch into it, so that hold repair does not pad
# its inputs. The rows of units that were not laid out again keep the figures
# of the synthesis that their layouts were made under.
set port_delays {
  alb_top            {900  50  900  50}
  alb_intake         {900  150 900  50}
  alb_snoop          {900  150 900  50}
  alb_regs           {900  150 900  50}
  alb_faultq         {900  150 1450 50}
  alb_cmdq           {900  150 900  50}
  alb_axi_master     {900  150 900  50}
  alb_ctx_cache      {900  150 900  50}
  alb_line_buf       {900  150 900  50}
  alb_pending        {900  150 1470 50}
  alb_walk_cache     {900  150 900  50}
  alb_walk_engine    {900  150 900  50}
}

# Port delays of a unit's families of ports, those that it shares with one
# other unit: input pattern, output pattern, then the four figures as above.
# Each family's maxima are measured on the cross-unit paths between the two
# units alone, with the same rounding and floor. They replace the unit's row,
# which would otherwise give an input-to-output path of the unit the period
# less the worst input and the worst output of two different neighbours.
set port_families {
  alb_walk_engine {
    {pb_we_*  we_pb_* 900 150 900  50}
    {lb_we_*  we_lb_* 900 150 900  50}
    {wc_we_*  we_wc_* 900 150 900  50}
    {ax_we_*  we_ax_* 900 150 900  50}
    {cq_inv_* we_cq_* 900 150 900  50}
    {sn_we_*  {}      900 150 900  50}
  }
}

# Take the unit from the layout flow, or the block
set unit alb_top
if {[info exists ::env(DESIGN_NAME)] && [dict exists $port_delays $::env(DESIGN_NAME)]} {
  set unit $::env(DESIGN_NAME)
}
lassign [dict get $port_delays $unit] in_max in_min out_max out_min
puts "constraints: port delays of $unit: input $in_max and $in_min, output $out_max and $out_min"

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

# Give each family of the unit's ports its own figures
if {[dict exists $port_families $unit]} {
  foreach family [dict get $port_families $unit] {
    lassign $family in_pattern out_pattern family_in_max family_in_min family_out_max family_out_min
    if {$in_pattern ne ""} {
      set family_inputs [get_ports -quiet $in_pattern]
      if {[llength $family_inputs] > 0} {
        set_input_delay -max $family_in_max -clock clk $family_inputs
        set_input_delay -min $family_in_min -clock clk $family_inputs
      }
    }
    if {$out_pattern ne ""} {
      set family_outputs [get_ports -quiet $out_pattern]
      if {[llength $family_outputs] > 0} {
        set_output_delay -max $family_out_max -clock clk $family_outputs
        set_output_delay -min $family_out_min -clock clk $family_outputs
      }
    }
    puts "constraints: port delays of $unit family $in_pattern $out_pattern: input $family_in_max and $family_in_min, output $family_out_max and $family_out_min"
  }
}

# Give the block's ports that a unit drives or reads the block's own budget, because a unit's
# measured figures describe only its paths to and from other units
lassign [dict get $port_delays alb_top] top_in_max top_in_min top_out_max
set block_inputs {}
foreach port $inputs {
  if {[regexp {^(cl_|m_axi_|snp_|apb_)} [get_name $port]]} {
    lappend block_inputs $port
  }
}
if {[llength $block_inputs] > 0} {
  set_input_delay -max $top_in_max -clock clk $block_inputs
  set_input_delay -min $top_in_min -clock clk $block_inputs
}
set block_outputs {}
foreach port [all_outputs] {
  if {[regexp {^(cl_|m_axi_|snp_|apb_|irq_)} [get_name $port]]} {
    lappend block_outputs $port
  }
}
if {[llength $block_outputs] > 0} {
  set_output_delay -max $top_out_max -clock clk $block_outputs
}

# Leave the reset untimed until placement has buffered it. The layout takes
# this exception back before the clock tree is built.
set_false_path -from [get_ports rst_n]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]
