# Mutant 36, zero extension of the ring size read

# Box the state table, which is the same on both sides. Derive it at the parameters
# of its instance first, because a box read with -lib keeps its default port
# widths, and only the low bits of a wider port would be compared.
[gold]
read_verilog -Irtl/include rtl/common/cw_ram_1r1w.v
read_verilog -Irtl/include rtl/common/cw_state_table.v
read_verilog -Irtl/include gold/rtl/ntf/cw_ntf_pipe.v
hierarchy -top cw_ntf_pipe
blackbox A:top %n
prep -top cw_ntf_pipe

[gate]
read_verilog -Irtl/include rtl/common/cw_ram_1r1w.v
read_verilog -Irtl/include rtl/common/cw_state_table.v
read_verilog -Irtl/include rtl/ntf/cw_ntf_pipe.v
hierarchy -top cw_ntf_pipe
blackbox A:top %n
prep -top cw_ntf_pipe

# Prove each bus as one partition
[partition *]
merge m_rop_*
merge entry_*
merge msi_*

# Use sby because the sat strategy of this eqy misses register differences
[strategy sby]
use sby
depth 2
engine smtbmc
