rtl/reg/cw_reg.v
