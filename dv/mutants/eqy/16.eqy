# Mutant 16, write client of the granted port

# Box the submodules, which are the same on both sides
[gold]
read_verilog -Irtl/include -lib rtl/common/cw_fifo.v rtl/common/cw_skid.v rtl/common/cw_rr_arb.v
read_verilog -Irtl/include gold/rtl/axm/cw_axm_wr.v
prep -top cw_axm_wr

[gate]
read_verilog -Irtl/include -lib rtl/common/cw_fifo.v rtl/common/cw_skid.v rtl/common/cw_rr_arb.v
read_verilog -Irtl/include rtl/axm/cw_axm_wr.v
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
