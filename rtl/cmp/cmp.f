rtl/cmp/cw_cmp.v
