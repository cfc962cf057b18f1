# Mutant 13, doorbell write response id

# Box the FIFOs, which are the same on both sides. Derive them at the parameters
# of the instances first, because a box read with -lib keeps its default port
# widths, and only the low bits of a wider port would be compared.
[gold]
read_verilog -Irtl/include rtl/common/cw_fifo.v
read_verilog -Irtl/include gold/rtl/db/cw_db.v
hierarchy -top cw_db
blackbox A:top %n
prep -top cw_db

[gate]
read_verilog -Irtl/include rtl/common/cw_fifo.v
read_verilog -Irtl/include rtl/db/cw_db.v
hierarchy -top cw_db
blackbox A:top %n
prep -top cw_db

# Prove each bus as one partition
[partition *]
merge s_db_*
merge m_*
merge aw_*
merge head_*
merge check_*

# Use sby because the sat strategy of this eqy misses register differences
[strategy sby]
use sby
depth 2
engine smtbmc
