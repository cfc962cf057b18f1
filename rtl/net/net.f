rtl/net/cw_net.v
