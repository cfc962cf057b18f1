rtl/axm/cw_axm.v
