rtl/rsp/cw_rsp_haz.v
rtl/rsp/cw_rsp_amo.v
rtl/rsp/cw_rsp_get_out.v
rtl/rsp/cw_rsp_get.v
rtl/rsp/cw_rsp_in.v
rtl/rsp/cw_rsp.v
