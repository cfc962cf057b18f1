[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I rtl/include rtl/net/cw_net_credit_ret.v dv/checkers/cw_net_credit_ret_prop_chk.sv dv/formal/cw_net_credit_ret_fv.sv --top cw_net_credit_ret_fv
prep -top cw_net_credit_ret_fv

[files]
rtl
dv
