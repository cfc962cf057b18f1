/* Conwy-RMA register map */
#ifndef CW_RMA_REGS_H
#define CW_RMA_REGS_H

/* Global registers, byte offsets in the AXI4-Lite window */
#define CW_REG_ID                 0x0000u /* RO  block identifier */
#define CW_REG_CTRL               0x0004u /* RW  [0] enable */
#define CW_REG_NODE_ID            0x0008u /* RW  [11:0] node ID */
#define CW_REG_STATUS             0x000cu /* RO  [0] teardown busy, [1] invalidation busy */
#define CW_REG_TIMEOUT            0x0010u /* RW  [15:0] get timeout, units of 256 cycles, 0 off */
#define CW_REG_VERSION            0x0014u /* RO  [15:8] major, [7:0] minor release */
#define CW_REG_TT_BASE_LO         0x0020u /* RW  translation table base [31:3] */
#define CW_REG_TT_BASE_HI         0x0024u /* RW  translation table base [47:32] */
#define CW_REG_TT_SIZE            0x0028u /* RW  number of table entries (pages) */
#define CW_REG_INV_CMD            0x0030u /* WO  start invalidation */
#define CW_REG_INV_PAGE_LO        0x0034u /* RW  NLA page number [31:0] */
#define CW_REG_INV_PAGE_HI        0x0038u /* RW  NLA page number [35:32] */
#define CW_REG_INV_STATUS         0x003cu /* RO/W1C [0] busy, [1] done */
#define CW_REG_TD_CMD             0x0040u /* WO  [7:0] context, starts teardown */
#define CW_REG_TD_STATUS          0x0044u /* RO/W1C [0] busy, [1] done, [15:8] context */
#define CW_REG_MSI_ADDR_LO        0x0050u /* RW  MSI address [31:2] */
#define CW_REG_MSI_ADDR_HI        0x0054u /* RW  MSI address [47:32] */

/* Error counters, 32-bit, saturating, write any value to clear */
#define CW_REG_CNT_DB_REJECT      0x0080u /* doorbells answered SLVERR */
#define CW_REG_CNT_LOCAL_ERR      0x0084u /* errors found at this node as origin */
#define CW_REG_CNT_NACK_TX        0x0088u /* NACKs sent by this node */
#define CW_REG_CNT_NACK_RX        0x008cu /* NACKs received for this node's commands */
#define CW_REG_CNT_STALE_DROP     0x0090u /* responses dropped, incarnation or context */
#define CW_REG_CNT_LATE_DROP      0x0094u /* responses dropped, tag free or generation */
#define CW_REG_CNT_ABORT_RX       0x0098u /* packets received cut or aborted */
#define CW_REG_CNT_OVERFLOW       0x009cu /* notifications dropped on full rings */
#define CW_REG_CNT_ACK_RX         0x00a0u /* ACKs received for this node's puts */
#define CW_REG_CNT_NTF_ERR        0x00a4u /* notification entry and MSI writes answered with an error */
#define CW_REG_CNT_RECV_FULL      0x00a8u /* sends refused for a full receive ring */

/* First error capture, held until ERR_INFO is written with bit 31 set */
#define CW_REG_ERR_INFO           0x00c0u /* [3:0] code, [11:4] context, [14:12] command, [15] remote, [31] valid */
#define CW_REG_ERR_NODE           0x00c4u /* [11:0] peer node */
#define CW_REG_ERR_ADDR_LO        0x00c8u /* address [31:0] */
#define CW_REG_ERR_ADDR_HI        0x00ccu /* address [47:32] */

/* Per-context table, 64 bytes a context, 0x4000 to 0x7fff */
#define CW_REG_CTX_BASE           0x4000u
#define CW_REG_CTX_STRIDE         0x0040u
#define CW_REG_CTX(ctx, reg)      (CW_REG_CTX_BASE + (ctx) * CW_REG_CTX_STRIDE + (reg))
#define CW_CTX_CTRL               0x00u /* RW  [0] enable, [1] privileged, [15:8] incarnation, [16] teardown RO */
#define CW_CTX_RING_BASE_LO       0x04u /* RW  ring base [31:4] */
#define CW_CTX_RING_BASE_HI       0x08u /* RW  ring base [47:32] */
#define CW_CTX_RING_SIZE          0x0cu /* RW  [4:0] log2 of the ring size in entries */
#define CW_CTX_RING_WRITE         0x10u /* RO  [15:0] hardware write index */
#define CW_CTX_RING_READ          0x14u /* RW  [15:0] software read index */
#define CW_CTX_RING_STATUS        0x18u /* RO/W1C [0] overflow, [1] write error */
#define CW_CTX_IRQ_MOD            0x1cu /* RW  [15:0] count threshold, [31:16] holdoff in 256 cycles */
#define CW_CTX_MSI_DATA           0x20u /* RW  MSI data */
#define CW_CTX_RECV_BASE_LO       0x24u /* RW  receive ring base [31:7] */
#define CW_CTX_RECV_BASE_HI       0x28u /* RW  receive ring base [47:32] */
#define CW_CTX_RECV_SIZE          0x2cu /* RW  [3:0] log2 of the receive ring size in slots */
#define CW_CTX_RECV_CTRL          0x30u /* RW  [0] enable */
#define CW_CTX_RECV_WRITE         0x34u /* RO  [15:0] hardware write index */
#define CW_CTX_RECV_READ          0x38u /* RW  [15:0] software read index */
#define CW_CTX_RECV_STATUS        0x3cu /* RO/W1C [0] refused, [1] drained RO, [31:16] slots owed a record RO */

/* Field values */
#define CW_REG_ID_VALUE           0x43574d41u /* "CWMA" */
#define CW_REG_VERSION_VALUE      0x00000101u /* release 1.1 */
#define CW_CTRL_ENABLE            0x00000001u
#define CW_STATUS_TD_BUSY         0x00000001u
#define CW_STATUS_INV_BUSY        0x00000002u
#define CW_CTX_CTRL_ENABLE        0x00000001u
#define CW_CTX_CTRL_PRIV          0x00000002u
#define CW_CTX_CTRL_INC_SHIFT     8
#define CW_CTX_CTRL_TEARDOWN      0x00010000u
#define CW_INV_CMD_PAGE           0x00000000u
#define CW_INV_CMD_CONTEXT        0x00000001u
#define CW_INV_CMD_ALL            0x00000002u
#define CW_INV_CMD_CTX_SHIFT      8
#define CW_INV_STATUS_BUSY        0x00000001u
#define CW_INV_STATUS_DONE        0x00000002u
#define CW_TD_STATUS_BUSY         0x00000001u
#define CW_TD_STATUS_DONE         0x00000002u
#define CW_TD_STATUS_CTX_SHIFT    8
#define CW_ERR_INFO_VALID         0x80000000u
#define CW_RING_STATUS_OVERFLOW   0x00000001u
#define CW_RING_STATUS_WRITE_ERR  0x00000002u
#define CW_RECV_CTRL_ENABLE       0x00000001u
#define CW_RECV_STATUS_REFUSED    0x00000001u
#define CW_RECV_STATUS_DRAINED    0x00000002u
#define CW_RECV_STATUS_COUNT_SHIFT 16
#define CW_RECV_SLOT_BYTES        128u
#define CW_RECV_RECORD_OFFSET     64u

#endif
