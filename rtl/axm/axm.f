rtl/axm/cw_axm_rd.v
rtl/axm/cw_axm_wr.v
rtl/axm/cw_axm.v
