[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I rtl/include -D CW_CTX_W_SIZE=1 -D CW_RECV_LOG_W_SIZE=2 -f rtl/common/common.f -f rtl/rcv/rcv.f dv/checkers/cw_rcv_prop_chk.sv dv/formal/cw_rcv_fv.sv --top cw_rcv_fv
prep -top cw_rcv_fv

[files]
rtl
dv
