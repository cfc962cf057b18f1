[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I rtl/include rtl/common/cw_ram_1r1w.v rtl/common/cw_ram_1r1w_tiled.v rtl/common/cw_state_table.v dv/checkers/cw_state_table_chk.sv dv/formal/cw_state_table_fv.sv --top cw_state_table_fv
prep -top cw_state_table_fv

[files]
rtl
dv
