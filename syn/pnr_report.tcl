# Per-corner layout summary

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Read extracted parasitics
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts "\[pnr\] FAIL: no $spef"
  exit 1
}
read_spef $spef

set out_dir $::env(CW_PNR_DIR)
set summary [open $out_dir/summary.txt w]

# Count standard cells without fill, tap and other physical-only cells
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isCore] && ![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary "port_latency $::env(CW_PORT_LATENCY)"

# Report worst slack per corner
foreach corner {WC BC} {
  set setup [sta::worst_slack -max -scene $corner]
  set hold [sta::worst_slack -min -scene $corner]
  puts $summary [format "setup_%s %.1f" $corner $setup]
  puts $summary [format "hold_%s %.1f" $corner $hold]
  report_checks -path_delay max -scenes $corner -format full_clock_expanded \
    -fields {slew cap fanout} > $out_dir/setup_$corner.rpt
  report_checks -path_delay min -scenes $corner -format full_clock_expanded \
    -fields {slew cap fanout} > $out_dir/hold_$corner.rpt
}

# Check routing
puts $summary "routed [design_is_routed]"
close $summary
