# Mutant 21, reset value of the planner's last-packet flag

# Box the FIFO and the flit output, which are the same on both sides. Derive them at the parameters
# of the instances first, because a box read with -lib keeps its default port
# widths, and only the low bits of a wider port would be compared.
[gold]
read_verilog -Irtl/include rtl/common/cw_fifo.v rtl/common/cw_flit_out.v
read_verilog -Irtl/include gold/rtl/rsp/cw_rsp_get_out.v
hierarchy -top cw_rsp_get_out
blackbox A:top %n
prep -top cw_rsp_get_out

[gate]
read_verilog -Irtl/include rtl/common/cw_fifo.v rtl/common/cw_flit_out.v
read_verilog -Irtl/include rtl/rsp/cw_rsp_get_out.v
hierarchy -top cw_rsp_get_out
blackbox A:top %n
prep -top cw_rsp_get_out

# Keep the planner state, its valid flag, the last-packet flag and the packet
# builder's take inside the partitions that read them, so the proof runs from
# their reset instead of from matched cut points. The builder reads the flag
# only on a take, which needs the valid flag, and a matched take or valid flag
# would be a free input. The take is also named plan_take and op_header.
[match *]
gold-nomatch take
gold-nomatch plan_take
gold-nomatch op_header
gate-nomatch take
gate-nomatch plan_take
gate-nomatch op_header
gold-nomatch plan_state_reg
gate-nomatch plan_state_reg
gold-nomatch plan_valid_reg
gate-nomatch plan_valid_reg
gold-nomatch plan_last_reg
gate-nomatch plan_last_reg

[partition *]
merge m_*

# Find the invariant with PDR, because the flag is written before the state
# that reads it can be reached
[strategy sby]
use sby
engine abc pdr
