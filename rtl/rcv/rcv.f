rtl/rcv/cw_rcv.v
