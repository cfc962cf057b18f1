rtl/req/cw_req_dec.v
rtl/req/cw_req_rd.v
rtl/req/cw_req_rob.v
rtl/req/cw_req_seq.v
rtl/req/cw_req_ntf.v
rtl/req/cw_req.v
