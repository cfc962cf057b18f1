rtl/ntf/cw_ntf_arb.v
rtl/ntf/cw_ntf_scan.v
rtl/ntf/cw_ntf_pipe.v
rtl/ntf/cw_ntf_out.v
rtl/ntf/cw_ntf.v
