# Mutant 21, reset value of the planner's last-packet flag

# Box the FIFO, which is the same on both sides
[gold]
read_verilog -Irtl/include -lib rtl/common/cw_fifo.v
read_verilog -Irtl/include gold/rtl/rsp/cw_rsp_get_out.v
prep -top cw_rsp_get_out

[gate]
read_verilog -Irtl/include -lib rtl/common/cw_fifo.v
read_verilog -Irtl/include rtl/rsp/cw_rsp_get_out.v
prep -top cw_rsp_get_out

# Keep the planner state and the flag inside one partition, so the proof runs
# from their reset instead of from matched cut points
[match *]
gold-nomatch plan_state_reg
gate-nomatch plan_state_reg
gold-nomatch plan_last_reg
gate-nomatch plan_last_reg

[partition *]
merge m_*

# Find the invariant with PDR, because the flag is written before the state
# that reads it can be reached
[strategy sby]
use sby
engine abc pdr
