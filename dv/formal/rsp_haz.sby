[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I rtl/include rtl/rsp/cw_rsp_haz.v dv/checkers/cw_rsp_haz_prop_chk.sv dv/formal/cw_rsp_haz_fv.sv --top cw_rsp_haz_fv
prep -top cw_rsp_haz_fv
chformal -remove cw_rsp_haz_fv/*haz_wait_older

[files]
rtl
dv
