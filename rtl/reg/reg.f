rtl/reg/cw_reg_axil.v
rtl/reg/cw_reg_mgmt.v
rtl/reg/cw_reg_issue.v
rtl/reg/cw_reg_td.v
rtl/reg/cw_reg_ctx.v
rtl/reg/cw_reg_err.v
rtl/reg/cw_reg.v
