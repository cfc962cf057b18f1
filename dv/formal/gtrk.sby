[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I rtl/include -D CW_TAG_W_SIZE=2 -f rtl/common/common.f -f rtl/gtrk/gtrk.f dv/checkers/cw_gtrk_prop_chk.sv dv/formal/cw_gtrk_fv.sv --top cw_gtrk_fv
prep -top cw_gtrk_fv
memory_map
opt -fast

[files]
rtl
dv
