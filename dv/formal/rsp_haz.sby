[options]
mode bmc
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I rtl/include -D CW_HAZ_INDEX_W_SIZE=2 rtl/rsp/cw_rsp_haz.v dv/checkers/cw_rsp_haz_prop_chk.sv dv/formal/cw_rsp_haz_fv.sv --top cw_rsp_haz_fv
prep -top cw_rsp_haz_fv

[files]
rtl
dv
