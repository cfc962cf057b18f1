[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I rtl/include rtl/common/cw_ram_1r1w.v rtl/common/cw_ram_1r1w_tiled.v rtl/common/cw_ram_fifo.v rtl/cmdq/cw_cmdq.v dv/checkers/cw_cmdq_prop_chk.sv dv/formal/cw_cmdq_fv.sv --top cw_cmdq_fv
prep -top cw_cmdq_fv

[files]
rtl
dv
