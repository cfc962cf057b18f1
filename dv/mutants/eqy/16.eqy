# Mutant 16, write client of the granted port

# Box the submodules, which are the same on both sides. Derive them at the parameters
# of the instances first, because a box read with -lib keeps its default port
# widths, and only the low bits of a wider port would be compared.
[gold]
read_verilog -Irtl/include rtl/common/cw_fifo.v rtl/common/cw_skid.v rtl/common/cw_rr_arb.v
read_verilog -Irtl/include gold/rtl/axm/cw_axm_wr.v
hierarchy -top cw_axm_wr
blackbox A:top %n
prep -top cw_axm_wr

[gate]
read_verilog -Irtl/include rtl/common/cw_fifo.v rtl/common/cw_skid.v rtl/common/cw_rr_arb.v
read_verilog -Irtl/include rtl/axm/cw_axm_wr.v
hierarchy -top cw_axm_wr
blackbox A:top %n
prep -top cw_axm_wr

# Prove each bus as one partition
[partition *]
merge m_axi_*
merge *_index

# Use sby because the sat strategy of this eqy misses register differences
[strategy sby]
use sby
depth 2
engine smtbmc
