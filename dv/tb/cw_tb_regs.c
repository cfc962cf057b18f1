/* Register map lookup for the testbench */
#include <string.h>

#include "cw_rma_regs.h"

/* Verilator compiles this file as C++, and the DPI imports use C linkage */
#ifdef __cplusplus
extern "C" {
#endif

#define ENTRY(name) { #name, (unsigned)(name) }

static const struct {
  const char *name;
  unsigned value;
} cw_tb_reg_table[] = {
    ENTRY(CW_REG_ID),
    ENTRY(CW_REG_CTRL),
    ENTRY(CW_REG_NODE_ID),
    ENTRY(CW_REG_STATUS),
    ENTRY(CW_REG_TIMEOUT),
    ENTRY(CW_REG_VERSION),
    ENTRY(CW_REG_TT_BASE_LO),
    ENTRY(CW_REG_TT_BASE_HI),
    ENTRY(CW_REG_TT_SIZE),
    ENTRY(CW_REG_INV_CMD),
    ENTRY(CW_REG_INV_PAGE_LO),
    ENTRY(CW_REG_INV_PAGE_HI),
    ENTRY(CW_REG_INV_STATUS),
    ENTRY(CW_REG_TD_CMD),
    ENTRY(CW_REG_TD_STATUS),
    ENTRY(CW_REG_MSI_ADDR_LO),
    ENTRY(CW_REG_MSI_ADDR_HI),
    ENTRY(CW_REG_CNT_DB_REJECT),
    ENTRY(CW_REG_CNT_LOCAL_ERR),
    ENTRY(CW_REG_CNT_NACK_TX),
    ENTRY(CW_REG_CNT_NACK_RX),
    ENTRY(CW_REG_CNT_STALE_DROP),
    ENTRY(CW_REG_CNT_LATE_DROP),
    ENTRY(CW_REG_CNT_ABORT_RX),
    ENTRY(CW_REG_CNT_OVERFLOW),
    ENTRY(CW_REG_CNT_ACK_RX),
    ENTRY(CW_REG_CNT_NTF_ERR),
    ENTRY(CW_REG_CNT_RECV_FULL),
    ENTRY(CW_REG_ERR_INFO),
    ENTRY(CW_REG_ERR_NODE),
    ENTRY(CW_REG_ERR_ADDR_LO),
    ENTRY(CW_REG_ERR_ADDR_HI),
    ENTRY(CW_REG_CTX_BASE),
    ENTRY(CW_REG_CTX_STRIDE),
    ENTRY(CW_CTX_CTRL),
    ENTRY(CW_CTX_RING_BASE_LO),
    ENTRY(CW_CTX_RING_BASE_HI),
    ENTRY(CW_CTX_RING_SIZE),
    ENTRY(CW_CTX_RING_WRITE),
    ENTRY(CW_CTX_RING_READ),
    ENTRY(CW_CTX_RING_STATUS),
    ENTRY(CW_CTX_IRQ_MOD),
    ENTRY(CW_CTX_MSI_DATA),
    ENTRY(CW_CTX_RECV_BASE_LO),
    ENTRY(CW_CTX_RECV_BASE_HI),
    ENTRY(CW_CTX_RECV_SIZE),
    ENTRY(CW_CTX_RECV_CTRL),
    ENTRY(CW_CTX_RECV_WRITE),
    ENTRY(CW_CTX_RECV_READ),
    ENTRY(CW_CTX_RECV_STATUS),
    ENTRY(CW_REG_ID_VALUE),
    ENTRY(CW_REG_VERSION_VALUE),
    ENTRY(CW_CTRL_ENABLE),
    ENTRY(CW_CTX_CTRL_ENABLE),
    ENTRY(CW_CTX_CTRL_PRIV),
    ENTRY(CW_CTX_CTRL_INC_SHIFT),
    ENTRY(CW_CTX_CTRL_TEARDOWN),
    ENTRY(CW_ERR_INFO_VALID),
    ENTRY(CW_RING_STATUS_OVERFLOW),
    ENTRY(CW_RING_STATUS_WRITE_ERR),
    ENTRY(CW_RECV_CTRL_ENABLE),
    ENTRY(CW_RECV_STATUS_REFUSED),
    ENTRY(CW_RECV_STATUS_DRAINED),
    ENTRY(CW_RECV_STATUS_COUNT_SHIFT),
};

/* Return a named constant, or -1 when the name is unknown */
long long cw_tb_reg_const(const char *name) {
  unsigned i;
  for (i = 0; i < sizeof(cw_tb_reg_table) / sizeof(cw_tb_reg_table[0]); i++) {
    if (strcmp(cw_tb_reg_table[i].name, name) == 0) return cw_tb_reg_table[i].value;
  }
  return -1;
}

/* Offset of one field in a context's table */
long long cw_tb_ctx_reg(int ctx, const char *name) {
  long long field = cw_tb_reg_const(name);
  if (field < 0) return -1;
  return CW_REG_CTX(ctx, (unsigned)field);
}

#ifdef __cplusplus
}
#endif
