// Conwy-RMA shared definitions

// Every unit includes the whole set inside its body but uses only part of it.
/* verilator lint_off UNUSEDPARAM */

// Basic widths
localparam integer CW_ADDR_W = 48;
localparam integer CW_NODE_W = 12;
`ifndef CW_CTX_W_SIZE
`define CW_CTX_W_SIZE 8
`endif
localparam integer CW_CTX_W = `CW_CTX_W_SIZE;
localparam integer CW_NUM_CTX = 1 << CW_CTX_W;
localparam integer CW_LEN_W = 13;
localparam integer CW_MAX_LEN = 4096;
localparam integer CW_PAGE_W = 12;
localparam integer CW_CMD_W = 3;
localparam integer CW_NTF_EN_W = 3;
localparam integer CW_INC_W = 8;
// Get tag width, set smaller only for proofs
`ifndef CW_TAG_W_SIZE
`define CW_TAG_W_SIZE 8
`endif
localparam integer CW_TAG_W = `CW_TAG_W_SIZE;
localparam integer CW_GEN_W = 8;
localparam integer CW_ERR_W = 4;
localparam integer CW_OFS_W = 12;
localparam integer CW_BEAT_W = 256;
localparam integer CW_STRB_W = 32;
localparam integer CW_CHUNK_BYTES = 256;
localparam integer CW_CHUNK_BEATS = 8;
localparam integer CW_FLIT_W = 2 * CW_BEAT_W;
localparam integer CW_CD_W = 128;

// Commands (doorbell address bits [11:9])
localparam [2:0] CW_CMD_PUT = 3'd0;
localparam [2:0] CW_CMD_GET = 3'd1;
localparam [2:0] CW_CMD_IMM_PUT = 3'd2;
localparam [2:0] CW_CMD_NTF_PUT = 3'd3;
localparam [2:0] CW_CMD_FADD = 3'd4;
localparam [2:0] CW_CMD_SWAP = 3'd5;
localparam [2:0] CW_CMD_CAS = 3'd6;
localparam [2:0] CW_CMD_SEND = 3'd7;

// Notification enable bits
localparam integer CW_NTF_EN_CMP = 0;
localparam integer CW_NTF_EN_RSP = 1;
localparam integer CW_NTF_EN_REQ = 2;

// Doorbell address fields
localparam integer CW_DB_WINDOW_W = 43;
localparam integer CW_DB_RSVD_LSB = 0;
localparam integer CW_DB_RSVD_W = 6;
localparam integer CW_DB_NTF_EN_LSB = 6;
localparam integer CW_DB_CMD_LSB = 9;
localparam integer CW_DB_BYPASS_BIT = 12;
localparam integer CW_DB_IRQ_BIT = 13;
localparam integer CW_DB_MGMT_BIT = 14;
localparam integer CW_DB_SRC_CTX_LSB = 15;
localparam integer CW_DB_DST_CTX_LSB = 23;
localparam integer CW_DB_DST_NODE_LSB = 31;
localparam [2:0] CW_DB_AWSIZE = 3'd4;
localparam [31:0] CW_DB_WSTRB = 32'h0000_ffff;

// Command data fields, put and get
localparam integer CW_CD_SRC_ADDR_LSB = 0;
localparam integer CW_CD_DST_ADDR_LSB = 48;
localparam integer CW_CD_LEN_LSB = 96;

// Command data fields, immediate put
localparam integer CW_CD_IMM_VALUE_LSB = 0;
localparam integer CW_CD_IMM_ADDR_LSB = 64;
localparam integer CW_CD_IMM_LEN_LSB = 112;
localparam integer CW_CD_IMM_LEN_W = 4;

// Command data fields, notification put
localparam integer CW_CD_NTF_VALUE_LSB = 0;
localparam integer CW_CD_NTF_VALUE8_LSB = 64;

// Command data fields, atomics
localparam integer CW_CD_AMO_OPERAND_LSB = 0;
localparam integer CW_CD_AMO_COMPARE_LSB = 0;
localparam integer CW_CD_AMO_SWAP_LSB = 32;
localparam integer CW_CD_AMO_ADDR_LSB = 64;

// Command queue entry
localparam integer CW_CQ_DATA_LSB = 0;
localparam integer CW_CQ_NTF_EN_LSB = 128;
localparam integer CW_CQ_CMD_LSB = 131;
localparam integer CW_CQ_BYPASS_BIT = 134;
localparam integer CW_CQ_IRQ_BIT = 135;
localparam integer CW_CQ_MGMT_BIT = 136;
localparam integer CW_CQ_SRC_CTX_LSB = 137;
localparam integer CW_CQ_DST_CTX_LSB = 145;
localparam integer CW_CQ_DST_NODE_LSB = 153;
localparam integer CW_CQ_KIND_LSB = 165;
localparam integer CW_CQ_KIND_W = 2;
localparam integer CW_CQ_W = 167;

// Command queue entry kinds. A send takes one command entry and three send-data entries.
localparam [1:0] CW_CQ_KIND_CMD = 2'd0;
localparam [1:0] CW_CQ_KIND_SEND_DATA = 2'd1;
localparam [1:0] CW_CQ_KIND_MARKER = 2'd2;
localparam integer CW_SEND_ENTRIES = 4;

// Send doorbell, one 64-byte store of two 32-byte beats
localparam [7:0] CW_DB_SEND_AWLEN = 8'd1;
localparam [31:0] CW_DB_SEND_WSTRB = 32'hffff_ffff;
localparam integer CW_SEND_BYTES = 64;
localparam integer CW_SEND_W = 8 * CW_SEND_BYTES;

// Packet types, bit 3 is the virtual channel
localparam [3:0] CW_PKT_PUT = 4'h0;
localparam [3:0] CW_PKT_IMM_PUT = 4'h1;
localparam [3:0] CW_PKT_NTF_PUT = 4'h2;
localparam [3:0] CW_PKT_GET_REQ = 4'h3;
localparam [3:0] CW_PKT_AMO_REQ = 4'h4;
localparam [3:0] CW_PKT_SEND = 4'h5;
localparam [3:0] CW_PKT_GET_RSP = 4'h8;
localparam [3:0] CW_PKT_AMO_RSP = 4'h9;
localparam [3:0] CW_PKT_NACK = 4'ha;
localparam [3:0] CW_PKT_ACK = 4'hb;
localparam integer CW_PKT_TYPE_W = 4;
localparam integer CW_PKT_VC_BIT = 3;

// Virtual channels
localparam CW_VC_REQ = 1'b0;
localparam CW_VC_RSP = 1'b1;

// Header flit, first beat
localparam integer CW_HDR_TYPE_LSB = 0;
localparam integer CW_HDR_DST_NODE_LSB = 4;
localparam integer CW_HDR_SRC_NODE_LSB = 16;
localparam integer CW_HDR_DST_CTX_LSB = 28;
localparam integer CW_HDR_SRC_CTX_LSB = 36;
localparam integer CW_HDR_INC_LSB = 44;
localparam integer CW_HDR_MGMT_BIT = 52;
localparam integer CW_HDR_PRIV_BIT = 53;
localparam integer CW_HDR_IRQ_BIT = 54;
localparam integer CW_HDR_BYPASS_BIT = 55;
localparam integer CW_HDR_NTF_EN_LSB = 56;
localparam integer CW_HDR_CMD_LSB = 59;
localparam integer CW_HDR_LEN_LSB = 62;
localparam integer CW_HDR_DST_ADDR_LSB = 75;
localparam integer CW_HDR_SRC_ADDR_LSB = 123;
localparam integer CW_HDR_TAG_LSB = 171;
localparam integer CW_HDR_GEN_LSB = 179;
localparam integer CW_HDR_OFS_LSB = 187;
localparam integer CW_HDR_ERR_LSB = 199;
localparam integer CW_HDR_USED_W = 203;

// Header flit, second beat
localparam integer CW_HDR1_CMD_DATA_LSB = 0;
localparam integer CW_HDR1_OLD_VALUE_LSB = 0;

// Notification entry
localparam integer CW_NE_DATA_LSB = 0;
localparam integer CW_NE_AUX_LSB = 64;
localparam integer CW_NE_PEER_NODE_LSB = 72;
localparam integer CW_NE_PEER_CTX_LSB = 84;
localparam integer CW_NE_CMD_LSB = 92;
localparam integer CW_NE_KIND_LSB = 95;
localparam integer CW_NE_LEN_LSB = 97;
localparam integer CW_NE_SLOT_LSB = 110;
localparam integer CW_NE_SLOT_W = 16;
localparam integer CW_NE_PHASE_BIT = 127;
localparam integer CW_NE_W = 128;
localparam [1:0] CW_NE_KIND_REQ = 2'd0;
localparam [1:0] CW_NE_KIND_RSP = 2'd1;
localparam [1:0] CW_NE_KIND_CMP = 2'd2;
localparam [1:0] CW_NE_KIND_ERR = 2'd3;

// Error codes
localparam [3:0] CW_ERR_NONE = 4'h0;
localparam [3:0] CW_ERR_BAD_LENGTH = 4'h1;
localparam [3:0] CW_ERR_PAGE_CROSS = 4'h2;
localparam [3:0] CW_ERR_BAD_ALIGN = 4'h3;
localparam [3:0] CW_ERR_XLAT_FAULT = 4'h4;
localparam [3:0] CW_ERR_READ = 4'h5;
localparam [3:0] CW_ERR_WRITE = 4'h6;
localparam [3:0] CW_ERR_TIMEOUT = 4'h7;
localparam [3:0] CW_ERR_ABORTED = 4'h8;
localparam [3:0] CW_ERR_CTX_DISABLED = 4'h9;
localparam [3:0] CW_ERR_MGMT_DENIED = 4'ha;
localparam [3:0] CW_ERR_NODE_DISABLED = 4'hb;
localparam [3:0] CW_ERR_UNSUPPORTED = 4'hc;
localparam [3:0] CW_ERR_NTF_WRITE = 4'hd;
localparam [3:0] CW_ERR_RECV_FULL = 4'he;
localparam [3:0] CW_ERR_RECV_DISABLED = 4'hf;

// AXI
localparam integer CW_AXI_ID_W = 7;
localparam integer CW_AXI_LEN_W = 8;
localparam integer CW_AXI_SIZE_W = 3;
localparam integer CW_AXI_BURST_W = 2;
localparam integer CW_AXI_RESP_W = 2;
localparam [2:0] CW_AXI_SIZE_32B = 3'd5;
localparam [1:0] CW_AXI_BURST_INCR = 2'b01;
localparam [1:0] CW_AXI_RESP_OKAY = 2'b00;
localparam [1:0] CW_AXI_RESP_SLVERR = 2'b10;
localparam integer CW_RD_IDS = 32;
localparam integer CW_RD_ID_W = 5;
localparam integer CW_RD_TAG_W = 8;
localparam integer CW_WR_SUB_ID_W = 4;

// AXI master clients (write ID is {client, sub-ID})
localparam integer CW_RD_CLIENTS = 3;
localparam integer CW_RD_CLIENT_REQ = 0;
localparam integer CW_RD_CLIENT_RSP = 1;
localparam integer CW_RD_CLIENT_TLB = 2;
localparam integer CW_WR_CLIENTS = 4;
localparam integer CW_WR_CLIENT_CMP_REQ = 0;
localparam integer CW_WR_CLIENT_CMP_RSP = 1;
localparam integer CW_WR_CLIENT_RSP = 2;
localparam integer CW_WR_CLIENT_NTF = 3;

// Network port beats carry data, head, tail and abort
localparam integer CW_NET_BEAT_W = CW_BEAT_W + 3;
localparam integer CW_INGRESS_REQ_FLITS = 64;
localparam integer CW_INGRESS_RSP_FLITS = 16;
localparam integer CW_MIN_PARTNER_FLITS = 16;

// Requester reorder-buffer slots and queues, set smaller only for layout
`ifndef CW_REQ_SLOTS_SIZE
`define CW_REQ_SLOTS_SIZE 32
`endif
`ifndef CW_REQ_CMD_DEPTH_SIZE
`define CW_REQ_CMD_DEPTH_SIZE 16
`endif
`ifndef CW_REQ_FETCH_DEPTH_SIZE
`define CW_REQ_FETCH_DEPTH_SIZE 16
`endif
localparam integer CW_REQ_SLOTS = `CW_REQ_SLOTS_SIZE;
localparam integer CW_REQ_CMD_DEPTH = `CW_REQ_CMD_DEPTH_SIZE;
localparam integer CW_REQ_FETCH_DEPTH = `CW_REQ_FETCH_DEPTH_SIZE;

// Get tracker tags, set fewer only for layout. The tag field keeps CW_TAG_W bits.
`ifndef CW_TAG_INDEX_W_SIZE
`define CW_TAG_INDEX_W_SIZE `CW_TAG_W_SIZE
`endif
localparam integer CW_TAG_INDEX_W = `CW_TAG_INDEX_W_SIZE;
localparam integer CW_NUM_TAGS = 1 << CW_TAG_INDEX_W;
localparam integer CW_TMO_W = 16;
localparam integer CW_TMO_UNIT_LOG2 = 8;

// Response lane claim kinds
localparam integer CW_CLM_KIND_W = 2;
localparam [1:0] CW_CLM_CHUNK = 2'd0;
localparam [1:0] CW_CLM_AMO = 2'd1;
localparam [1:0] CW_CLM_ACK = 2'd2;
localparam [1:0] CW_CLM_NACK = 2'd3;

// Notification request fields (entry without its phase)
localparam integer CW_WORD_W = 64;
localparam integer CW_AUX_W = 8;
localparam integer CW_NE_KIND_W = 2;
localparam integer CW_NE_BODY_W = CW_NE_LEN_LSB + CW_LEN_W;

// Outgoing flit queue of the requester and the responder, set shallower only
// for layout
`ifndef CW_OUT_FLITS_SIZE
`define CW_OUT_FLITS_SIZE 4
`endif
localparam integer CW_OUT_FLITS = `CW_OUT_FLITS_SIZE;

// Responder landing slots, set fewer only for layout
`ifndef CW_LAND_SLOT_W_SIZE
`define CW_LAND_SLOT_W_SIZE 4
`endif
localparam integer CW_LAND_SLOT_W = `CW_LAND_SLOT_W_SIZE;
localparam integer CW_LAND_SLOTS = 1 << CW_LAND_SLOT_W;
// Hazard table entries, set smaller only for proofs
`ifndef CW_HAZ_INDEX_W_SIZE
`define CW_HAZ_INDEX_W_SIZE 3
`endif
localparam integer CW_HAZ_INDEX_W = `CW_HAZ_INDEX_W_SIZE;
localparam integer CW_HAZ_ENTRIES = 1 << CW_HAZ_INDEX_W;
localparam integer CW_HAZ_WORD_LSB = 3;
localparam integer CW_RSP_CMP_CLIENTS = 2;
localparam integer CW_RSP_RD_AMO_BIT = 7;
localparam integer CW_RSP_WSLOTS = 16;
// Requests waiting for translation, set fewer only for layout
`ifndef CW_RSP_WAIT_DEPTH_SIZE
`define CW_RSP_WAIT_DEPTH_SIZE 4
`endif
localparam integer CW_RSP_WAIT_DEPTH = `CW_RSP_WAIT_DEPTH_SIZE;
localparam integer CW_INB_EPOCHS = 2;

// Completer response lane write slots (AXI sub-ID), set fewer only for layout
`ifndef CW_CMPRSP_WSLOTS_SIZE
`define CW_CMPRSP_WSLOTS_SIZE 16
`endif
localparam integer CW_CMPRSP_WSLOTS = `CW_CMPRSP_WSLOTS_SIZE;
// Completer response lane payload beats, set fewer only for layout
// The FIFO holds a whole chunk, so the next packet's header is claimed and looked up while this
// chunk waits for its translation. With fewer beats a stream of back-to-back response packets
// loses a cycle at every full chunk.
`ifndef CW_CMPRSP_BEATS_SIZE
`define CW_CMPRSP_BEATS_SIZE 8
`endif
localparam integer CW_CMPRSP_BEATS = `CW_CMPRSP_BEATS_SIZE;

// Completer request lane operation slots, set smaller only for proofs
`ifndef CW_CMP_SLOTS_SIZE
`define CW_CMP_SLOTS_SIZE 64
`endif
localparam integer CW_CMP_SLOTS = `CW_CMP_SLOTS_SIZE;

// Completer request lane operation queue, set shallower only for layout
`ifndef CW_CMP_QUEUE_DEPTH_SIZE
`define CW_CMP_QUEUE_DEPTH_SIZE 64
`endif
localparam integer CW_CMP_QUEUE_DEPTH = `CW_CMP_QUEUE_DEPTH_SIZE;

// Translation
localparam integer CW_PAGE_NUM_W = 36;
localparam integer CW_FRAME_W = 36;
localparam integer CW_TT_SIZE_W = 32;
// Set index width, set smaller only for proofs and layout
`ifndef CW_TLB_SET_W_SIZE
`define CW_TLB_SET_W_SIZE 8
`endif
localparam integer CW_TLB_SET_W = `CW_TLB_SET_W_SIZE;
localparam integer CW_TLB_SETS = 1 << CW_TLB_SET_W;
localparam integer CW_TLB_WAYS = 4;
// Table walks, set fewer only for layout. The walk number indexes the walk
// table, so the count must be a power of two of at least 2.
`ifndef CW_TLB_WALKS_SIZE
`define CW_TLB_WALKS_SIZE 8
`endif
localparam integer CW_TLB_WALKS = `CW_TLB_WALKS_SIZE;
localparam integer CW_TLB_CLIENTS = 4;
localparam integer CW_TLB_CLIENT_REQ = 0;
localparam integer CW_TLB_CLIENT_RSP = 1;
localparam integer CW_TLB_CLIENT_CMPREQ = 2;
localparam integer CW_TLB_CLIENT_CMPRSP = 3;
localparam integer CW_TTE_VALID_BIT = 0;
localparam integer CW_TTE_READ_BIT = 1;
localparam integer CW_TTE_WRITE_BIT = 2;
localparam integer CW_TTE_OWNER_LSB = 4;
localparam integer CW_TTE_FRAME_LSB = 12;
localparam integer CW_TTE_W = 64;
localparam integer CW_INV_KIND_W = 2;
localparam [1:0] CW_INV_PAGE = 2'd0;
localparam [1:0] CW_INV_CTX = 2'd1;
localparam [1:0] CW_INV_ALL = 2'd2;

// Notification engine sources and write sub-IDs
localparam integer CW_NTF_SRCS = 4;
localparam integer CW_NTF_SRC_REQ = 0;
localparam integer CW_NTF_SRC_TRK = 1;
localparam integer CW_NTF_SRC_RSP = 2;
localparam integer CW_NTF_SRC_CMP = 3;
localparam [3:0] CW_NTF_SUB_ENTRY = 4'd0;
localparam [3:0] CW_NTF_SUB_MSI = 4'd1;
localparam integer CW_NE_BYTES = 16;

// Ring state
localparam integer CW_RING_IDX_W = 16;
localparam integer CW_RING_LOG_W = 5;
localparam integer CW_RING_MAX_LOG = 15;
localparam integer CW_RING_BASE_LSB = 4;
localparam integer CW_IRQ_COUNT_W = 16;
localparam integer CW_IRQ_HOLDOFF_W = 16;
localparam integer CW_IRQ_UNIT_LOG2 = 8;
localparam integer CW_MSI_DATA_W = 32;
localparam integer CW_MSI_ADDR_LSB = 2;

// Ring-state register operations, indexed by (per-context offset - 4) / 4
localparam integer CW_ROP_INDEX_W = 3;
localparam [2:0] CW_ROP_RING_BASE_LO = 3'd0;
localparam [2:0] CW_ROP_RING_BASE_HI = 3'd1;
localparam [2:0] CW_ROP_RING_SIZE = 3'd2;
localparam [2:0] CW_ROP_RING_WRITE = 3'd3;
localparam [2:0] CW_ROP_RING_READ = 3'd4;
localparam [2:0] CW_ROP_RING_STATUS = 3'd5;
localparam [2:0] CW_ROP_IRQ_MOD = 3'd6;
localparam [2:0] CW_ROP_MSI_DATA = 3'd7;

// Receive rings: 128-byte slots, message at +0, record at +64
localparam integer CW_RECV_SLOT_LOG2 = 7;
localparam integer CW_RECV_REC_OFS = 64;
localparam integer CW_RECV_BASE_LSB = 7;
`ifndef CW_RECV_LOG_W_SIZE
`define CW_RECV_LOG_W_SIZE 4
`endif
localparam integer CW_RECV_LOG_W = `CW_RECV_LOG_W_SIZE;
localparam integer CW_RECV_MAX_LOG = (1 << CW_RECV_LOG_W) - 1;
localparam integer CW_RECV_IDX_W = CW_RECV_MAX_LOG + 1;
localparam integer CW_RECV_COUNT_W = 16;

// Receive-ring register operations, indexed by (per-context offset - 0x24) / 4
localparam integer CW_RCVOP_INDEX_W = 3;
localparam [2:0] CW_RCVOP_BASE_LO = 3'd0;
localparam [2:0] CW_RCVOP_BASE_HI = 3'd1;
localparam [2:0] CW_RCVOP_SIZE = 3'd2;
localparam [2:0] CW_RCVOP_CTRL = 3'd3;
localparam [2:0] CW_RCVOP_WRITE = 3'd4;
localparam [2:0] CW_RCVOP_READ = 3'd5;
localparam [2:0] CW_RCVOP_STATUS = 3'd6;

// Register file access
localparam integer CW_REG_ADDR_W = 16;
localparam integer CW_REG_DATA_W = 32;
localparam integer CW_REG_STRB_W = 4;
localparam integer CW_MGMT_LEN = 4;
/* verilator lint_on UNUSEDPARAM */
