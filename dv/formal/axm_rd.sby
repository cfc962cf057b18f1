[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I rtl/include rtl/common/cw_rr_arb.v rtl/common/cw_skid.v rtl/axm/cw_axm_rd.v dv/checkers/cw_axm_rd_prop_chk.sv dv/formal/cw_axm_rd_fv.sv --top cw_axm_rd_fv
prep -top cw_axm_rd_fv

[files]
rtl
dv
