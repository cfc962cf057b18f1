# Mutant 11, reset value of the write engine's abandon flag

# Box the skid buffer, which is the same on both sides. Derive it at the parameters
# of its instance first, because a box read with -lib keeps its default port
# widths, and only the low bits of a wider port would be compared.
[gold]
read_verilog -Irtl/include rtl/common/cw_skid.v
read_verilog -Irtl/include gold/rtl/cmp/cw_cmp_write.v
hierarchy -top cw_cmp_write
blackbox A:top %n
prep -top cw_cmp_write

[gate]
read_verilog -Irtl/include rtl/common/cw_skid.v
read_verilog -Irtl/include rtl/cmp/cw_cmp_write.v
hierarchy -top cw_cmp_write
blackbox A:top %n
prep -top cw_cmp_write

# Keep the state and the abandon flag sequential, so the proof runs from their
# reset. The flag is read only in the data state, and every way into it starts
# an operation, which clears the flag.
[match *]
gold-nomatch state_reg
gate-nomatch state_reg
gold-nomatch abandon_reg
gate-nomatch abandon_reg

[partition *]
merge m_*

[strategy sby]
use sby
engine abc pdr
