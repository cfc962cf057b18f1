[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I rtl/include -D CW_TLB_SET_W_SIZE=1 rtl/tlb/cw_tlb_inv.v dv/checkers/cw_tlb_inv_prop_chk.sv dv/formal/cw_tlb_inv_fv.sv --top cw_tlb_inv_fv
prep -top cw_tlb_inv_fv

[files]
rtl
dv
