rtl/cmdq/cw_cmdq.v
