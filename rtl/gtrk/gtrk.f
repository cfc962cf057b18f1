rtl/gtrk/cw_gtrk_pick.v
rtl/gtrk/cw_gtrk_pool.v
rtl/gtrk/cw_gtrk_scan.v
rtl/gtrk/cw_gtrk_hold.v
rtl/gtrk/cw_gtrk_ntf.v
rtl/gtrk/cw_gtrk.v
