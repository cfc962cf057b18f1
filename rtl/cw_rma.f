+incdir+rtl/include
-f rtl/common/common.f
-f rtl/reg/reg.f
-f rtl/db/db.f
-f rtl/cmdq/cmdq.f
-f rtl/req/req.f
-f rtl/net/net.f
-f rtl/cmp/cmp.f
-f rtl/gtrk/gtrk.f
-f rtl/rsp/rsp.f
-f rtl/axm/axm.f
-f rtl/tlb/tlb.f
-f rtl/rcv/rcv.f
-f rtl/ntf/ntf.f
rtl/top/cw_rma.v
