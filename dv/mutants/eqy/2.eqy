# Mutant 2, error address high word

[gold]
read_verilog -Irtl/include gold/rtl/reg/cw_reg_err.v
prep -top cw_reg_err

[gate]
read_verilog -Irtl/include rtl/reg/cw_reg_err.v
prep -top cw_reg_err

# Prove each bus as one partition
[partition *]
merge err_*
merge count_*

# Use sby because the sat strategy of this eqy misses register differences
[strategy sby]
use sby
depth 2
engine smtbmc
