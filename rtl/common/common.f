rtl/common/cw_ram_1r1w.v
rtl/common/cw_ram_1rw.v
rtl/common/cw_state_table.v
rtl/common/cw_fifo.v
rtl/common/cw_ram_fifo.v
rtl/common/cw_skid.v
rtl/common/cw_rr_arb.v
rtl/common/cw_epoch_count.v
rtl/common/cw_flit_out.v
rtl/common/cw_slot_flags.v
