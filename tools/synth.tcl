# Synthesis of alb_top at the slow corner
# Usage: gatesyn tools/synth.tcl OUTDIR

set out_dir [lindex $argv 0]
file mkdir $out_dir
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Read the slow-corner cells, ahead of the macros, since the first library sets the time unit
foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
} {
  read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $lib_dir/$lib
}

# Read the RAM macros, whose one Liberty file serves both corners
foreach macro {
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
  fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39
  fakeram_32x46 fakeram_64x20 fakeram_64x22 fakeram_256x64 fakeram_256x128 fakeram_512x8
} {
  read_liberty $lib_dir/$macro.lib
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

# Let arrays outside the RAM wrappers build from flops, as the wrappers do at 4,096 bits or less
set_memory_limit 65536

# Keep every module for the report by unit, with logic optimised across their borders
set_keep_hierarchy -all -across
read_rtl -top alb_top -include rtl/include -ignore_assertions {*}$rtl_files
link_design alb_top
read_sdc syn/alb_top.sdc

# Build and report
synthesize -effort medium
report_results
report_design_area
report_wns -max
report_tns -max
report_memories
report_checks -path_count 5000 -format end > $out_dir/alb_top_paths_end.rpt
report_checks -path_count 5 > $out_dir/alb_top_paths.rpt
report_cell_usage > $out_dir/alb_top_cells.rpt
write_netlist $out_dir/alb_top_synth.v
