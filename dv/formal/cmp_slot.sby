[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I rtl/include -D CW_CMP_SLOTS_SIZE=2 rtl/common/cw_fifo.v rtl/common/cw_ram_1r1w.v rtl/common/cw_ram_1r1w_tiled.v rtl/cmp/cw_cmp_slot.v dv/checkers/cw_cmp_slot_prop_chk.sv dv/formal/cw_cmp_slot_fv.sv --top cw_cmp_slot_fv
prep -top cw_cmp_slot_fv

[files]
rtl
dv
