# Cross-unit paths of the synthesized block, for the unit port budgets
# Usage: sta -exit tools/unit_paths.tcl, with SYNTH_DIR and PATHS (endpoints) in the environment

set synth_dir $::env(SYNTH_DIR)
set path_count $::env(PATHS)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Read the slow-corner cells and the RAM macros, as the synthesis did
foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
} {
  read_liberty $lib_dir/$lib
}
foreach macro [split [string trim [read [open syn/pnr/macros.txt]]] "\n"] {
  read_liberty $lib_dir/$macro.lib
}

# Time the netlist of make synth under the block's constraints
read_verilog $synth_dir/alb_top_synth.v
link_design alb_top
read_sdc syn/alb_top.sdc

# Report the worst paths of the block, one per endpoint. A filter by the
# ports of each unit makes the search over the whole block again for every
# unit, which takes far longer, and the worst paths cover the budgets.
report_checks -group_path_count $path_count -endpoint_path_count 1 -format full -digits 1 \
  > $synth_dir/alb_top_unit_paths.rpt
