# Flat netlist for Verilator

yosys -import

set netlist $::env(GLS_NETLIST)
set out $::env(GLS_FLAT)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Read cell functions from the slow-corner Liberty
foreach lib [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] {
  read_liberty -ignore_miss_func $lib
}

# Read the macro models and the netlist
foreach model [glob syn/models/*.v] {
  read_verilog $model
}
read_verilog $netlist

# Flatten into one module
hierarchy -check -top cw_rma
yosys proc
flatten
opt_clean -purge
write_verilog -noattr $out

# Restore the top-level parameters the testbench sets, at their synthesized values
set handle [open $out r]
set text [read $handle]
close $handle
set parameters "#(\n  parameter integer DB_ID_W = 8,\n  parameter integer PARTNER_REQ_FLITS = 64,\n  parameter integer PARTNER_RSP_FLITS = 16\n) "
if {![regsub {module cw_rma\(} $text "module cw_rma $parameters\(" text]} {
  puts "\[gls\] FAIL: no cw_rma module in $out"
  exit 1
}
set handle [open $out w]
puts -nonewline $handle "/* verilator lint_off UNUSEDPARAM */\n$text"
close $handle
