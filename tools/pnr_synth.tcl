# Synthesis of one unit for the layout flow
# Usage: gatesyn tools/pnr_synth.tcl TOP OUTDIR DEFINES MACRO_LIBS
# DEFINES is one word of comma-separated macro names, or - for none

set top [lindex $argv 0]
set out_dir [lindex $argv 1]
set defines [lindex $argv 2]
set macro_libs [lrange $argv 3 end]
file mkdir $out_dir
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Read the slow-corner cells, then the RAM macros
foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
} {
  read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $lib_dir/$lib
}
foreach lib $macro_libs {
  read_liberty $lib
}

# Read the RTL named by the file list
set rtl_files {}
set list_file [open rtl/alb.f r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line] || [string match "+*" $line] || [string match "-*" $line]} {
    continue
  }
  lappend rtl_files $line
}
close $list_file

# Build the RAM wrappers that still hold arrays from flops
set_memory_limit 65536
set_design_rules -same_polarity
set define_args {}
if {$defines ne "-"} {
  foreach name [split $defines ,] {
    lappend define_args -define $name=1
  }
}
read_rtl -top $top -include rtl/include -ignore_assertions {*}$define_args {*}$rtl_files
link_design $top

# Name the unit to the constraints, which take its port delays from their table
set ::env(DESIGN_NAME) $top
read_sdc syn/alb_top.sdc

# Keep the stages for the equivalence check
synthesize -effort medium -stages $out_dir/${top}_stages
report_results
report_design_area
report_wns -max
write_netlist $out_dir/${top}.v
