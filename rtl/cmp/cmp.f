rtl/cmp/cw_cmp_parse.v
rtl/cmp/cw_cmp_recv.v
rtl/cmp/cw_cmp_write.v
rtl/cmp/cw_cmp_slot.v
rtl/cmp/cw_cmp_reply.v
rtl/cmp/cw_cmp_release.v
rtl/cmp/cw_cmp_rwrite.v
rtl/cmp/cw_cmp_resp.v
rtl/cmp/cw_cmp.v
