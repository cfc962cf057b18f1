rtl/tlb/cw_tlb_rbuf.v
rtl/tlb/cw_tlb_walk.v
rtl/tlb/cw_tlb_array.v
rtl/tlb/cw_tlb_inv.v
rtl/tlb/cw_tlb.v
