[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I rtl/include rtl/net/cw_net_vc_arb.v dv/checkers/cw_net_vc_arb_prop_chk.sv dv/formal/cw_net_vc_arb_fv.sv --top cw_net_vc_arb_fv
prep -top cw_net_vc_arb_fv

[files]
rtl
dv
