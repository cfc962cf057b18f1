rtl/req/cw_req.v
