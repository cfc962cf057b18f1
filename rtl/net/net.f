rtl/net/cw_net_src_fifo.v
rtl/net/cw_net_src_arb.v
rtl/net/cw_net_vc_arb.v
rtl/net/cw_net_rx.v
rtl/net/cw_net_rx_buf.v
rtl/net/cw_net_req_demux.v
rtl/net/cw_net_credit_ret.v
rtl/net/cw_net.v
