# Whole-design elaboration check

set top cw_rma
set rtl_list rtl/cw_rma.f
set out_dir build/elab
if {[info exists ::env(ELAB_DIR)]} {
  set out_dir $::env(ELAB_DIR)
}
file mkdir $out_dir
set latch_report $out_dir/latches.rpt
set check_report $out_dir/check.rpt
file delete -force $latch_report $check_report

# Return the first number matched in a report, or fail
proc report_count {path pattern what} {
  if {![file exists $path]} {
    puts "\[elab\] FAIL: no $what report"
    exit 1
  }
  set handle [open $path r]
  set text [read $handle]
  close $handle
  if {![regexp $pattern $text -> count]} {
    puts "\[elab\] FAIL: $what report has no summary line"
    exit 1
  }
  return $count
}

# Read and flatten
puts "\[elab\] reading $rtl_list"
yosys read_slang -f $rtl_list --top $top
yosys hierarchy -check -top $top
puts "\[elab\] proc and flatten"
yosys proc
yosys flatten

# Count inferred latches
yosys tee -q -o $latch_report select -count t:\$dlatch t:\$adlatch t:\$dlatchsr
set latches [report_count $latch_report {(\d+) objects?\.} latch]

# Check loops and drivers
yosys tee -q -o $check_report check
set problems [report_count $check_report {Found and reported (\d+) problems?\.} check]

set handle [open $check_report r]
set check_text [read $handle]
close $handle
set loops [regexp -all {found logic loop} $check_text]
set conflicts [regexp -all {multiple conflicting drivers} $check_text]
set undriven [regexp -all {used but has no driver} $check_text]

puts "\[elab\] latches $latches, logic loops $loops, multiply driven $conflicts,\
  undriven $undriven, check problems $problems"
if {$latches != 0 || $problems != 0} {
  puts "\[elab\] FAIL: see $check_report and $latch_report"
  exit 1
}
puts "\[elab\] PASS"
