// Register file and context control

module cw_reg (
    clk,
    rst_n,
    s_reg_awaddr,
    s_reg_awvalid,
    s_reg_awready,
    s_reg_wdata,
    s_reg_wstrb,
    s_reg_wvalid,
    s_reg_wready,
    s_reg_bresp,
    s_reg_bvalid,
    s_reg_bready,
    s_reg_araddr,
    s_reg_arvalid,
    s_reg_arready,
    s_reg_rdata,
    s_reg_rresp,
    s_reg_rvalid,
    s_reg_rready,
    node_id,
    global_enable,
    ctx_enable,
    ctx_priv,
    ctx_teardown,
    ctx_incarnation,
    timeout,
    db_reject,
    req_err_valid,
    req_err_code,
    req_err_ctx,
    req_err_node,
    req_err_cmd,
    req_err_addr,
    trk_err_valid,
    trk_err_code,
    trk_err_ctx,
    trk_err_node,
    trk_err_cmd,
    trk_err_addr,
    nack_rx_valid,
    nack_rx_code,
    nack_rx_ctx,
    nack_rx_node,
    nack_rx_cmd,
    nack_rx_addr,
    nack_tx,
    rsp_nack_tx,
    late_drop,
    ack_rx,
    stale_drop,
    abort_rx,
    tt_base,
    tt_size,
    msi_addr,
    m_inv_valid,
    m_inv_kind,
    m_inv_ctx,
    m_inv_page,
    inv_busy,
    inv_done,
    m_rop_valid,
    m_rop_ready,
    m_rop_write,
    m_rop_ctx,
    m_rop_index,
    m_rop_wdata,
    m_rop_wstrb,
    s_rop_valid,
    s_rop_rdata,
    m_rcvop_valid,
    m_rcvop_ready,
    m_rcvop_write,
    m_rcvop_ctx,
    m_rcvop_index,
    m_rcvop_wdata,
    m_rcvop_wstrb,
    s_rcvop_valid,
    s_rcvop_rdata,
    recv_full,
    td_begin,
    overflow,
    ntf_err_valid,
    ntf_err_ctx,
    ntf_err_cmd,
    ntf_err_addr,
    s_mw_valid,
    s_mw_ready,
    s_mw_addr,
    s_mw_data,
    s_mw_strb,
    m_mw_done,
    m_mw_err,
    s_mr_valid,
    s_mr_ready,
    s_mr_addr,
    m_mr_valid,
    m_mr_data,
    m_mr_err,
    td_mark_valid,
    td_mark_ready,
    td_mark_ctx,
    td_marker_done,
    td_ctx,
    td_tags_clear,
    inb_epoch,
    cmp_inb_open,
    rsp_inb_open,
    td_ntf_idle
);

  `include "cw_rma_defs.vh"
  `include "cw_byte_merge.vh"

  input wire clk;
  input wire rst_n;

  // AXI4-Lite slave
  input wire [CW_REG_ADDR_W-1:0] s_reg_awaddr;
  input wire s_reg_awvalid;
  output wire s_reg_awready;
  input wire [CW_REG_DATA_W-1:0] s_reg_wdata;
  input wire [CW_REG_STRB_W-1:0] s_reg_wstrb;
  input wire s_reg_wvalid;
  output wire s_reg_wready;
  output wire [CW_AXI_RESP_W-1:0] s_reg_bresp;
  output wire s_reg_bvalid;
  input wire s_reg_bready;
  input wire [CW_REG_ADDR_W-1:0] s_reg_araddr;
  input wire s_reg_arvalid;
  output wire s_reg_arready;
  output wire [CW_REG_DATA_W-1:0] s_reg_rdata;
  output wire [CW_AXI_RESP_W-1:0] s_reg_rresp;
  output wire s_reg_rvalid;
  input wire s_reg_rready;

  // Configuration and context state
  output wire [CW_NODE_W-1:0] node_id;
  output wire global_enable;
  output wire [CW_NUM_CTX-1:0] ctx_enable;
  output wire [CW_NUM_CTX-1:0] ctx_priv;
  output wire [CW_NUM_CTX-1:0] ctx_teardown;
  output wire [CW_NUM_CTX*CW_INC_W-1:0] ctx_incarnation;
  output wire [CW_TMO_W-1:0] timeout;

  // Events
  input wire db_reject;
  input wire req_err_valid;
  input wire [CW_ERR_W-1:0] req_err_code;
  input wire [CW_CTX_W-1:0] req_err_ctx;
  input wire [CW_NODE_W-1:0] req_err_node;
  input wire [CW_CMD_W-1:0] req_err_cmd;
  input wire [CW_ADDR_W-1:0] req_err_addr;
  input wire trk_err_valid;
  input wire [CW_ERR_W-1:0] trk_err_code;
  input wire [CW_CTX_W-1:0] trk_err_ctx;
  input wire [CW_NODE_W-1:0] trk_err_node;
  input wire [CW_CMD_W-1:0] trk_err_cmd;
  input wire [CW_ADDR_W-1:0] trk_err_addr;
  input wire nack_rx_valid;
  input wire [CW_ERR_W-1:0] nack_rx_code;
  input wire [CW_CTX_W-1:0] nack_rx_ctx;
  input wire [CW_NODE_W-1:0] nack_rx_node;
  input wire [CW_CMD_W-1:0] nack_rx_cmd;
  input wire [CW_ADDR_W-1:0] nack_rx_addr;
  input wire nack_tx;
  input wire rsp_nack_tx;
  input wire late_drop;
  input wire ack_rx;
  input wire stale_drop;
  input wire abort_rx;

  // Translation table and invalidation
  output wire [CW_ADDR_W-1:0] tt_base;
  output wire [CW_TT_SIZE_W-1:0] tt_size;
  output wire [CW_ADDR_W-1:0] msi_addr;
  output wire m_inv_valid;
  output wire [CW_INV_KIND_W-1:0] m_inv_kind;
  output wire [CW_CTX_W-1:0] m_inv_ctx;
  output wire [CW_PAGE_NUM_W-1:0] m_inv_page;
  input wire inv_busy;
  input wire inv_done;

  // Ring register operations
  output wire m_rop_valid;
  input wire m_rop_ready;
  output wire m_rop_write;
  output wire [CW_CTX_W-1:0] m_rop_ctx;
  output wire [CW_ROP_INDEX_W-1:0] m_rop_index;
  output wire [CW_REG_DATA_W-1:0] m_rop_wdata;
  output wire [CW_REG_STRB_W-1:0] m_rop_wstrb;
  input wire s_rop_valid;
  input wire [CW_REG_DATA_W-1:0] s_rop_rdata;
  input wire overflow;
  input wire ntf_err_valid;
  input wire [CW_CTX_W-1:0] ntf_err_ctx;
  input wire [CW_CMD_W-1:0] ntf_err_cmd;
  input wire [CW_ADDR_W-1:0] ntf_err_addr;

  // Receive-ring register operations and events
  output wire m_rcvop_valid;
  input wire m_rcvop_ready;
  output wire m_rcvop_write;
  output wire [CW_CTX_W-1:0] m_rcvop_ctx;
  output wire [CW_RCVOP_INDEX_W-1:0] m_rcvop_index;
  output wire [CW_REG_DATA_W-1:0] m_rcvop_wdata;
  output wire [CW_REG_STRB_W-1:0] m_rcvop_wstrb;
  input wire s_rcvop_valid;
  input wire [CW_REG_DATA_W-1:0] s_rcvop_rdata;
  input wire recv_full;

  // Management access
  input wire s_mw_valid;
  output wire s_mw_ready;
  input wire [CW_REG_ADDR_W-1:0] s_mw_addr;
  input wire [CW_REG_DATA_W-1:0] s_mw_data;
  input wire [CW_REG_STRB_W-1:0] s_mw_strb;
  output wire m_mw_done;
  output wire m_mw_err;
  input wire s_mr_valid;
  output wire s_mr_ready;
  input wire [CW_REG_ADDR_W-1:0] s_mr_addr;
  output wire m_mr_valid;
  output wire [CW_REG_DATA_W-1:0] m_mr_data;
  output wire m_mr_err;

  // Teardown
  output wire td_mark_valid;
  input wire td_mark_ready;
  output wire [CW_CTX_W-1:0] td_mark_ctx;
  input wire td_marker_done;
  output wire [CW_CTX_W-1:0] td_ctx;
  input wire td_tags_clear;
  output wire inb_epoch;
  input wire [CW_INB_EPOCHS-1:0] cmp_inb_open;
  input wire [CW_INB_EPOCHS-1:0] rsp_inb_open;
  input wire td_ntf_idle;
  output wire td_begin;

  // Register offsets
  localparam [CW_REG_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam [CW_REG_ADDR_W-1:0] REG_CTRL = 16'h0004;
  localparam [CW_REG_ADDR_W-1:0] REG_NODE_ID = 16'h0008;
  localparam [CW_REG_ADDR_W-1:0] REG_STATUS = 16'h000c;
  localparam [CW_REG_ADDR_W-1:0] REG_TIMEOUT = 16'h0010;
  localparam [CW_REG_ADDR_W-1:0] REG_VERSION = 16'h0014;
  localparam [CW_REG_ADDR_W-1:0] REG_TT_BASE_LO = 16'h0020;
  localparam [CW_REG_ADDR_W-1:0] REG_TT_BASE_HI = 16'h0024;
  localparam [CW_REG_ADDR_W-1:0] REG_TT_SIZE = 16'h0028;
  localparam [CW_REG_ADDR_W-1:0] REG_INV_CMD = 16'h0030;
  localparam [CW_REG_ADDR_W-1:0] REG_INV_PAGE_LO = 16'h0034;
  localparam [CW_REG_ADDR_W-1:0] REG_INV_PAGE_HI = 16'h0038;
  localparam [CW_REG_ADDR_W-1:0] REG_INV_STATUS = 16'h003c;
  localparam [CW_REG_ADDR_W-1:0] REG_TD_CMD = 16'h0040;
  localparam [CW_REG_ADDR_W-1:0] REG_TD_STATUS = 16'h0044;
  localparam [CW_REG_ADDR_W-1:0] REG_MSI_ADDR_LO = 16'h0050;
  localparam [CW_REG_ADDR_W-1:0] REG_MSI_ADDR_HI = 16'h0054;
  localparam [CW_REG_ADDR_W-1:0] REG_CNT_FIRST = 16'h0080;
  localparam [CW_REG_ADDR_W-1:0] REG_CNT_LAST = 16'h00a8;
  localparam [CW_REG_ADDR_W-1:0] REG_ERR_INFO = 16'h00c0;
  localparam [CW_REG_ADDR_W-1:0] REG_ERR_NODE = 16'h00c4;
  localparam [CW_REG_ADDR_W-1:0] REG_ERR_ADDR_LO = 16'h00c8;
  localparam [CW_REG_ADDR_W-1:0] REG_ERR_ADDR_HI = 16'h00cc;
  localparam [CW_REG_ADDR_W-1:0] REG_CTX_BASE = 16'h4000;
  localparam integer CTX_INDEX_LSB = 6;
  localparam [CTX_INDEX_LSB-1:0] CTX_CTRL = 6'h00;
  localparam [CTX_INDEX_LSB-1:0] CTX_RING_FIRST = 6'h04;
  localparam [CTX_INDEX_LSB-1:0] CTX_RING_LAST = 6'h20;
  localparam [CTX_INDEX_LSB-1:0] CTX_RECV_FIRST = 6'h24;
  localparam integer CNT_INDEX_LSB = 2;
  localparam integer CNT_INDEX_W = 4;
  localparam integer CTRL_ENABLE_BIT = 0;
  localparam [CW_REG_DATA_W-1:0] ID_VALUE = 32'h4357_4d41;
  localparam [CW_REG_DATA_W-1:0] VERSION_VALUE = 32'h0000_0101;

  // Implemented register bits
  localparam [CW_REG_DATA_W-1:0] CTRL_MASK = 32'h0000_0001;
  localparam [CW_REG_DATA_W-1:0] NODE_ID_MASK = 32'h0000_0fff;
  localparam [CW_REG_DATA_W-1:0] TIMEOUT_MASK = 32'h0000_ffff;
  localparam [CW_REG_DATA_W-1:0] TT_BASE_LO_MASK = 32'hffff_fff8;
  localparam [CW_REG_DATA_W-1:0] HI_MASK = 32'h0000_ffff;
  localparam [CW_REG_DATA_W-1:0] WORD_MASK = 32'hffff_ffff;
  localparam [CW_REG_DATA_W-1:0] MSI_ADDR_LO_MASK = 32'hffff_fffc;
  localparam [CW_REG_DATA_W-1:0] INV_PAGE_HI_MASK = 32'h0000_000f;

  // Address fields
  localparam integer WORD_LSB = $clog2(CW_REG_STRB_W);
  localparam integer REGION_LSB = CTX_INDEX_LSB + CW_CTX_W;
  localparam integer REGION_W = CW_REG_ADDR_W - REGION_LSB;
  localparam integer CTX_WORD_W = CTX_INDEX_LSB - WORD_LSB;

  // Field positions
  localparam integer INV_KIND_LSB = 0;
  localparam integer INV_CTX_LSB = 8;
  localparam integer TD_CTX_LSB = 0;
  localparam integer TD_STATUS_CTX_LSB = 8;
  localparam integer TT_BASE_LSB = 3;
  localparam integer STATUS_TD_BIT = 0;
  localparam integer STATUS_INV_BIT = 1;
  localparam integer BUSY_BIT = 0;
  localparam integer DONE_BIT = 1;
  localparam integer CTX_CTRL_STRB_W = 2;

  // Counter order
  // A counter's index is its word offset from CNT_DB_REJECT.
  localparam integer COUNTERS = 11;
  localparam integer CNT_DB_REJECT = 0;
  localparam integer CNT_LOCAL_ERR = 1;
  localparam integer CNT_NACK_TX = 2;
  localparam integer CNT_NACK_RX = 3;
  localparam integer CNT_STALE_DROP = 4;
  localparam integer CNT_LATE_DROP = 5;
  localparam integer CNT_ABORT_RX = 6;
  localparam integer CNT_OVERFLOW = 7;
  localparam integer CNT_ACK_RX = 8;
  localparam integer CNT_NTF_ERR = 9;
  localparam integer CNT_RECV_FULL = 10;
  localparam integer COUNT_ADD_W = 2;

  // Register selects
  localparam integer SEL_W = 5;
  localparam [SEL_W-1:0] SEL_NONE = 5'd0;
  localparam [SEL_W-1:0] SEL_ID = 5'd1;
  localparam [SEL_W-1:0] SEL_CTRL = 5'd2;
  localparam [SEL_W-1:0] SEL_NODE_ID = 5'd3;
  localparam [SEL_W-1:0] SEL_STATUS = 5'd4;
  localparam [SEL_W-1:0] SEL_TIMEOUT = 5'd5;
  localparam [SEL_W-1:0] SEL_TT_BASE_LO = 5'd6;
  localparam [SEL_W-1:0] SEL_TT_BASE_HI = 5'd7;
  localparam [SEL_W-1:0] SEL_TT_SIZE = 5'd8;
  localparam [SEL_W-1:0] SEL_MSI_ADDR_LO = 5'd9;
  localparam [SEL_W-1:0] SEL_MSI_ADDR_HI = 5'd10;
  localparam [SEL_W-1:0] SEL_COUNTER = 5'd11;
  localparam [SEL_W-1:0] SEL_ERR_INFO = 5'd12;
  localparam [SEL_W-1:0] SEL_ERR_NODE = 5'd13;
  localparam [SEL_W-1:0] SEL_ERR_ADDR_LO = 5'd14;
  localparam [SEL_W-1:0] SEL_ERR_ADDR_HI = 5'd15;
  localparam [SEL_W-1:0] SEL_CTX_CTRL = 5'd16;
  localparam [SEL_W-1:0] SEL_INV_CMD = 5'd17;
  localparam [SEL_W-1:0] SEL_INV_PAGE_LO = 5'd18;
  localparam [SEL_W-1:0] SEL_INV_PAGE_HI = 5'd19;
  localparam [SEL_W-1:0] SEL_INV_STATUS = 5'd20;
  localparam [SEL_W-1:0] SEL_TD_CMD = 5'd21;
  localparam [SEL_W-1:0] SEL_TD_STATUS = 5'd22;
  localparam [SEL_W-1:0] SEL_CTX_RING = 5'd23;
  localparam [SEL_W-1:0] SEL_VERSION = 5'd24;
  localparam [SEL_W-1:0] SEL_CTX_RECV = 5'd25;

  // Pending port accesses
  wire axi_wr_req;
  wire [CW_REG_ADDR_W-1:0] axi_wr_addr;
  wire [CW_REG_DATA_W-1:0] axi_wr_data;
  wire [CW_REG_STRB_W-1:0] axi_wr_strb;
  wire axi_rd_req;
  wire [CW_REG_ADDR_W-1:0] axi_rd_addr;
  wire mw_req;
  wire [CW_REG_ADDR_W-1:0] mw_addr;
  wire [CW_REG_DATA_W-1:0] mw_data;
  wire [CW_REG_STRB_W-1:0] mw_strb;
  wire mr_req;
  wire [CW_REG_ADDR_W-1:0] mr_addr;

  // Issue and answer strobes
  wire axi_wr_issue;
  wire axi_rd_issue;
  wire mw_issue;
  wire mr_issue;
  wire axi_wr_answer;
  wire axi_rd_answer;
  wire mw_answer;
  wire mr_answer;
  wire axi_wr_rop;
  wire axi_rd_rop;
  wire mw_rop;
  wire mr_rop;
  wire rop_rcv;

  // Register bus
  wire wr_valid;
  wire [CW_REG_ADDR_W-1:0] wr_addr = mw_issue ? mw_addr : axi_wr_addr;
  wire [CW_REG_DATA_W-1:0] wr_data = mw_issue ? mw_data : axi_wr_data;
  wire [CW_REG_STRB_W-1:0] wr_strb = mw_issue ? mw_strb : axi_wr_strb;
  wire [CW_REG_ADDR_W-1:0] rd_addr = mr_issue ? mr_addr : axi_rd_addr;
  reg [CW_REG_DATA_W-1:0] rd_data;
  wire [SEL_W-1:0] wr_sel = decode(wr_addr[CW_REG_ADDR_W-1:WORD_LSB]);
  wire [SEL_W-1:0] rd_sel = decode(rd_addr[CW_REG_ADDR_W-1:WORD_LSB]);
  wire wr_any = wr_valid && (wr_strb != {CW_REG_STRB_W{1'b0}});
  wire wr_error;
  wire rd_error = (rd_sel == SEL_NONE);

  // Port answers
  // A ring answer can meet a local access on another port, so each port takes its own.
  wire [CW_REG_DATA_W-1:0] engine_rdata = rop_rcv ? s_rcvop_rdata : s_rop_rdata;
  wire axi_wr_error = wr_error && !axi_wr_rop;
  wire axi_rd_error = rd_error && !axi_rd_rop;
  wire [CW_REG_DATA_W-1:0] axi_rd_answer_data = axi_rd_rop ? engine_rdata : rd_data;
  wire mw_error = wr_error && !mw_rop;
  wire mr_error = rd_error && !mr_rop;
  wire [CW_REG_DATA_W-1:0] mr_answer_data = mr_rop ? engine_rdata : rd_data;

  // Stored global registers
  reg [CW_REG_DATA_W-1:0] ctrl_reg;
  reg [CW_REG_DATA_W-1:0] node_id_reg;
  reg [CW_REG_DATA_W-1:0] timeout_reg;
  reg [CW_REG_DATA_W-1:0] tt_base_lo_reg;
  reg [CW_REG_DATA_W-1:0] tt_base_hi_reg;
  reg [CW_REG_DATA_W-1:0] tt_size_reg;
  reg [CW_REG_DATA_W-1:0] msi_addr_lo_reg;
  reg [CW_REG_DATA_W-1:0] msi_addr_hi_reg;
  reg [CW_REG_DATA_W-1:0] inv_page_lo_reg;
  reg [CW_REG_DATA_W-1:0] inv_page_hi_reg;

  // Invalidation command
  reg inv_valid_reg;
  reg [CW_INV_KIND_W-1:0] inv_kind_reg;
  reg [CW_CTX_W-1:0] inv_ctx_reg;
  reg inv_wait_reg;
  reg inv_done_reg;
  wire inv_busy_seen = inv_busy || inv_wait_reg;
  wire inv_refuse = (wr_sel == SEL_INV_CMD) && inv_busy_seen;
  wire inv_start = wr_any && (wr_sel == SEL_INV_CMD) && !inv_busy_seen;
  wire inv_done_clear = wr_valid && (wr_sel == SEL_INV_STATUS) && wr_strb[0] && wr_data[DONE_BIT];
  wire [CW_INV_KIND_W-1:0] inv_command_kind =
      wr_data[INV_KIND_LSB+:CW_INV_KIND_W] & {CW_INV_KIND_W{wr_strb[0]}};
  wire [CW_CTX_W-1:0] inv_command_ctx = wr_data[INV_CTX_LSB+:CW_CTX_W] & {CW_CTX_W{wr_strb[1]}};

  // Teardown command
  wire td_busy;
  wire td_done;
  wire [CW_CTX_W-1:0] td_status_ctx;
  wire td_finish;
  wire td_refuse = (wr_sel == SEL_TD_CMD) && td_busy;
  wire td_start = wr_any && (wr_sel == SEL_TD_CMD) && !td_busy;
  wire td_done_clear = wr_valid && (wr_sel == SEL_TD_STATUS) && wr_strb[0] && wr_data[DONE_BIT];
  wire [CW_CTX_W-1:0] td_command_ctx = wr_data[TD_CTX_LSB+:CW_CTX_W] & {CW_CTX_W{wr_strb[0]}};

  assign wr_error = (wr_sel == SEL_NONE) || inv_refuse || td_refuse;

  // Status words
  reg [CW_REG_DATA_W-1:0] status_value;
  reg [CW_REG_DATA_W-1:0] inv_status_value;
  reg [CW_REG_DATA_W-1:0] td_status_value;

  // Counters, first error and contexts
  wire [COUNTERS*COUNT_ADD_W-1:0] count_add;
  reg [COUNTERS-1:0] count_clear;
  wire [COUNTERS*CW_REG_DATA_W-1:0] count_value;
  wire [CNT_INDEX_W-1:0] wr_count_index = wr_addr[CNT_INDEX_LSB+:CNT_INDEX_W];
  wire [CNT_INDEX_W-1:0] rd_count_index = rd_addr[CNT_INDEX_LSB+:CNT_INDEX_W];
  wire err_clear = wr_valid && (wr_sel == SEL_ERR_INFO) && wr_strb[CW_REG_STRB_W-1] &&
      wr_data[CW_REG_DATA_W-1];
  wire [CW_REG_DATA_W-1:0] err_info;
  wire [CW_REG_DATA_W-1:0] err_node;
  wire [CW_REG_DATA_W-1:0] err_addr_lo;
  wire [CW_REG_DATA_W-1:0] err_addr_hi;
  wire [CW_REG_DATA_W-1:0] rd_ctx_ctrl;

  // Byte offsets are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, wr_addr[WORD_LSB-1:0], rd_addr[WORD_LSB-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  assign node_id = node_id_reg[CW_NODE_W-1:0];
  assign global_enable = ctrl_reg[CTRL_ENABLE_BIT];
  assign timeout = timeout_reg[CW_TMO_W-1:0];
  assign tt_base = {
    tt_base_hi_reg[CW_ADDR_W-CW_REG_DATA_W-1:0],
    tt_base_lo_reg[CW_REG_DATA_W-1:TT_BASE_LSB],
    {TT_BASE_LSB{1'b0}}
  };
  assign tt_size = tt_size_reg[CW_TT_SIZE_W-1:0];
  assign msi_addr = {
    msi_addr_hi_reg[CW_ADDR_W-CW_REG_DATA_W-1:0],
    msi_addr_lo_reg[CW_REG_DATA_W-1:CW_MSI_ADDR_LSB],
    {CW_MSI_ADDR_LSB{1'b0}}
  };
  assign m_inv_valid = inv_valid_reg;
  assign m_inv_kind = inv_kind_reg;
  assign m_inv_ctx = inv_ctx_reg;
  assign m_inv_page = {inv_page_hi_reg[CW_PAGE_NUM_W-CW_REG_DATA_W-1:0], inv_page_lo_reg};

  // Decode a register address
  function [SEL_W-1:0] decode;
    input [CW_REG_ADDR_W-WORD_LSB-1:0] index;
    reg [CW_REG_ADDR_W-1:0] word;
    begin
      word   = {index, {WORD_LSB{1'b0}}};
      decode = SEL_NONE;
      if (word[REGION_LSB+:REGION_W] == REG_CTX_BASE[REGION_LSB+:REGION_W]) begin
        if (word[0+:CTX_INDEX_LSB] == CTX_CTRL) begin
          decode = SEL_CTX_CTRL;
        end else if (word[0+:CTX_INDEX_LSB] <= CTX_RING_LAST) begin
          decode = SEL_CTX_RING;
        end else begin
          decode = SEL_CTX_RECV;
        end
      end else if ((word >= REG_CNT_FIRST) && (word <= REG_CNT_LAST)) begin
        decode = SEL_COUNTER;
      end else begin
        case (word)
          REG_ID:          decode = SEL_ID;
          REG_CTRL:        decode = SEL_CTRL;
          REG_NODE_ID:     decode = SEL_NODE_ID;
          REG_STATUS:      decode = SEL_STATUS;
          REG_TIMEOUT:     decode = SEL_TIMEOUT;
          REG_VERSION:     decode = SEL_VERSION;
          REG_TT_BASE_LO:  decode = SEL_TT_BASE_LO;
          REG_TT_BASE_HI:  decode = SEL_TT_BASE_HI;
          REG_TT_SIZE:     decode = SEL_TT_SIZE;
          REG_INV_CMD:     decode = SEL_INV_CMD;
          REG_INV_PAGE_LO: decode = SEL_INV_PAGE_LO;
          REG_INV_PAGE_HI: decode = SEL_INV_PAGE_HI;
          REG_INV_STATUS:  decode = SEL_INV_STATUS;
          REG_TD_CMD:      decode = SEL_TD_CMD;
          REG_TD_STATUS:   decode = SEL_TD_STATUS;
          REG_MSI_ADDR_LO: decode = SEL_MSI_ADDR_LO;
          REG_MSI_ADDR_HI: decode = SEL_MSI_ADDR_HI;
          REG_ERR_INFO:    decode = SEL_ERR_INFO;
          REG_ERR_NODE:    decode = SEL_ERR_NODE;
          REG_ERR_ADDR_LO: decode = SEL_ERR_ADDR_LO;
          REG_ERR_ADDR_HI: decode = SEL_ERR_ADDR_HI;
          default:         decode = SEL_NONE;
        endcase
      end
    end
  endfunction

  // Test for an engine ring register
  function ring;
    input [REGION_W-1:0] region;
    input [CTX_WORD_W-1:0] word;
    begin
      ring = (region == REG_CTX_BASE[REGION_LSB+:REGION_W]) &&
          (word >= CTX_RING_FIRST[WORD_LSB+:CTX_WORD_W]) &&
          (word <= CTX_RING_LAST[WORD_LSB+:CTX_WORD_W]);
    end
  endfunction

  // Test for a receive-ring register
  // The receive registers run to the end of the context's block, so there is no upper bound.
  function recv;
    input [REGION_W-1:0] region;
    input [CTX_WORD_W-1:0] word;
    begin
      recv = (region == REG_CTX_BASE[REGION_LSB+:REGION_W]) &&
          (word >= CTX_RECV_FIRST[WORD_LSB+:CTX_WORD_W]);
    end
  endfunction

  // AXI4-Lite slave
  cw_reg_axil u_axil (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_reg_awaddr (s_reg_awaddr),
      .s_reg_awvalid(s_reg_awvalid),
      .s_reg_awready(s_reg_awready),
      .s_reg_wdata  (s_reg_wdata),
      .s_reg_wstrb  (s_reg_wstrb),
      .s_reg_wvalid (s_reg_wvalid),
      .s_reg_wready (s_reg_wready),
      .s_reg_bresp  (s_reg_bresp),
      .s_reg_bvalid (s_reg_bvalid),
      .s_reg_bready (s_reg_bready),
      .s_reg_araddr (s_reg_araddr),
      .s_reg_arvalid(s_reg_arvalid),
      .s_reg_arready(s_reg_arready),
      .s_reg_rdata  (s_reg_rdata),
      .s_reg_rresp  (s_reg_rresp),
      .s_reg_rvalid (s_reg_rvalid),
      .s_reg_rready (s_reg_rready),
      .wr_req       (axi_wr_req),
      .wr_addr      (axi_wr_addr),
      .wr_data      (axi_wr_data),
      .wr_strb      (axi_wr_strb),
      .wr_issue     (axi_wr_issue),
      .wr_answer    (axi_wr_answer),
      .wr_error     (axi_wr_error),
      .rd_req       (axi_rd_req),
      .rd_addr      (axi_rd_addr),
      .rd_issue     (axi_rd_issue),
      .rd_answer    (axi_rd_answer),
      .rd_data      (axi_rd_answer_data),
      .rd_error     (axi_rd_error)
  );

  // Management ports
  cw_reg_mgmt u_mgmt (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_mw_valid(s_mw_valid),
      .s_mw_ready(s_mw_ready),
      .s_mw_addr (s_mw_addr),
      .s_mw_data (s_mw_data),
      .s_mw_strb (s_mw_strb),
      .m_mw_done (m_mw_done),
      .m_mw_err  (m_mw_err),
      .s_mr_valid(s_mr_valid),
      .s_mr_ready(s_mr_ready),
      .s_mr_addr (s_mr_addr),
      .m_mr_valid(m_mr_valid),
      .m_mr_data (m_mr_data),
      .m_mr_err  (m_mr_err),
      .wr_req    (mw_req),
      .wr_addr   (mw_addr),
      .wr_data   (mw_data),
      .wr_strb   (mw_strb),
      .wr_issue  (mw_issue),
      .wr_answer (mw_answer),
      .wr_error  (mw_error),
      .rd_req    (mr_req),
      .rd_addr   (mr_addr),
      .rd_issue  (mr_issue),
      .rd_answer (mr_answer),
      .rd_data   (mr_answer_data),
      .rd_error  (mr_error)
  );

  // Classify engine accesses
  wire axi_wr_ring = ring(axi_wr_addr[REGION_LSB+:REGION_W], axi_wr_addr[WORD_LSB+:CTX_WORD_W]);
  wire axi_rd_ring = ring(axi_rd_addr[REGION_LSB+:REGION_W], axi_rd_addr[WORD_LSB+:CTX_WORD_W]);
  wire mw_ring = ring(mw_addr[REGION_LSB+:REGION_W], mw_addr[WORD_LSB+:CTX_WORD_W]);
  wire mr_ring = ring(mr_addr[REGION_LSB+:REGION_W], mr_addr[WORD_LSB+:CTX_WORD_W]);
  wire axi_wr_rcv = recv(axi_wr_addr[REGION_LSB+:REGION_W], axi_wr_addr[WORD_LSB+:CTX_WORD_W]);
  wire axi_rd_rcv = recv(axi_rd_addr[REGION_LSB+:REGION_W], axi_rd_addr[WORD_LSB+:CTX_WORD_W]);
  wire mw_rcv = recv(mw_addr[REGION_LSB+:REGION_W], mw_addr[WORD_LSB+:CTX_WORD_W]);
  wire mr_rcv = recv(mr_addr[REGION_LSB+:REGION_W], mr_addr[WORD_LSB+:CTX_WORD_W]);

  // Access issue and ring operations
  cw_reg_issue u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .axi_wr_req   (axi_wr_req),
      .axi_wr_ring  (axi_wr_ring || axi_wr_rcv),
      .axi_rd_req   (axi_rd_req),
      .axi_rd_ring  (axi_rd_ring || axi_rd_rcv),
      .mw_req       (mw_req),
      .mw_ring      (mw_ring || mw_rcv),
      .mr_req       (mr_req),
      .mr_ring      (mr_ring || mr_rcv),
      .axi_wr_rcv   (axi_wr_rcv),
      .axi_rd_rcv   (axi_rd_rcv),
      .mw_rcv       (mw_rcv),
      .mr_rcv       (mr_rcv),
      .axi_wr_issue (axi_wr_issue),
      .axi_rd_issue (axi_rd_issue),
      .mw_issue     (mw_issue),
      .mr_issue     (mr_issue),
      .wr_local     (wr_valid),
      .axi_wr_answer(axi_wr_answer),
      .axi_rd_answer(axi_rd_answer),
      .mw_answer    (mw_answer),
      .mr_answer    (mr_answer),
      .axi_wr_rop   (axi_wr_rop),
      .axi_rd_rop   (axi_rd_rop),
      .mw_rop       (mw_rop),
      .mr_rop       (mr_rop),
      .rop_rcv      (rop_rcv),
      .wr_addr      (wr_addr),
      .wr_data      (wr_data),
      .wr_strb      (wr_strb),
      .rd_addr      (rd_addr),
      .m_rop_valid  (m_rop_valid),
      .m_rop_ready  (m_rop_ready),
      .m_rop_write  (m_rop_write),
      .m_rop_ctx    (m_rop_ctx),
      .m_rop_index  (m_rop_index),
      .m_rop_wdata  (m_rop_wdata),
      .m_rop_wstrb  (m_rop_wstrb),
      .s_rop_valid  (s_rop_valid),
      .m_rcvop_valid(m_rcvop_valid),
      .m_rcvop_ready(m_rcvop_ready),
      .m_rcvop_write(m_rcvop_write),
      .m_rcvop_ctx  (m_rcvop_ctx),
      .m_rcvop_index(m_rcvop_index),
      .m_rcvop_wdata(m_rcvop_wdata),
      .m_rcvop_wstrb(m_rcvop_wstrb),
      .s_rcvop_valid(s_rcvop_valid)
  );

  // Write the global registers
  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg        <= {CW_REG_DATA_W{1'b0}};
      node_id_reg     <= {CW_REG_DATA_W{1'b0}};
      timeout_reg     <= {CW_REG_DATA_W{1'b0}};
      tt_base_lo_reg  <= {CW_REG_DATA_W{1'b0}};
      tt_base_hi_reg  <= {CW_REG_DATA_W{1'b0}};
      tt_size_reg     <= {CW_REG_DATA_W{1'b0}};
      msi_addr_lo_reg <= {CW_REG_DATA_W{1'b0}};
      msi_addr_hi_reg <= {CW_REG_DATA_W{1'b0}};
      inv_page_lo_reg <= {CW_REG_DATA_W{1'b0}};
      inv_page_hi_reg <= {CW_REG_DATA_W{1'b0}};
    end else if (wr_valid) begin
      case (wr_sel)
        SEL_CTRL: ctrl_reg <= byte_merge(ctrl_reg, wr_data, wr_strb, CTRL_MASK);
        SEL_NODE_ID: node_id_reg <= byte_merge(node_id_reg, wr_data, wr_strb, NODE_ID_MASK);
        SEL_TIMEOUT: timeout_reg <= byte_merge(timeout_reg, wr_data, wr_strb, TIMEOUT_MASK);
        SEL_TT_BASE_LO:
        tt_base_lo_reg <= byte_merge(tt_base_lo_reg, wr_data, wr_strb, TT_BASE_LO_MASK);
        SEL_TT_BASE_HI: tt_base_hi_reg <= byte_merge(tt_base_hi_reg, wr_data, wr_strb, HI_MASK);
        SEL_TT_SIZE: tt_size_reg <= byte_merge(tt_size_reg, wr_data, wr_strb, WORD_MASK);
        SEL_MSI_ADDR_LO:
        msi_addr_lo_reg <= byte_merge(msi_addr_lo_reg, wr_data, wr_strb, MSI_ADDR_LO_MASK);
        SEL_MSI_ADDR_HI: msi_addr_hi_reg <= byte_merge(msi_addr_hi_reg, wr_data, wr_strb, HI_MASK);
        SEL_INV_PAGE_LO:
        inv_page_lo_reg <= byte_merge(inv_page_lo_reg, wr_data, wr_strb, WORD_MASK);
        SEL_INV_PAGE_HI:
        inv_page_hi_reg <= byte_merge(inv_page_hi_reg, wr_data, wr_strb, INV_PAGE_HI_MASK);
        default: ;
      endcase
    end
  end

  // Start and track an invalidation
  always @(posedge clk) begin
    if (!rst_n) begin
      inv_valid_reg <= 1'b0;
      inv_kind_reg  <= {CW_INV_KIND_W{1'b0}};
      inv_ctx_reg   <= {CW_CTX_W{1'b0}};
      inv_wait_reg  <= 1'b0;
    end else begin
      inv_valid_reg <= inv_start;
      if (inv_start) begin
        inv_kind_reg <= inv_command_kind;
        inv_ctx_reg  <= inv_command_ctx;
        inv_wait_reg <= 1'b1;
      end else if (inv_busy || inv_done) begin
        inv_wait_reg <= 1'b0;
      end
    end
  end

  // Latch invalidation done
  // A new done wins over a clear in the same cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      inv_done_reg <= 1'b0;
    end else if (inv_done) begin
      inv_done_reg <= 1'b1;
    end else if (inv_done_clear) begin
      inv_done_reg <= 1'b0;
    end
  end

  // Teardown sequencer
  cw_reg_td u_td (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (td_start),
      .start_ctx     (td_command_ctx),
      .done_clear    (td_done_clear),
      .busy          (td_busy),
      .done          (td_done),
      .ctx           (td_status_ctx),
      .finish        (td_finish),
      .inb_epoch     (inb_epoch),
      .td_mark_valid (td_mark_valid),
      .td_mark_ready (td_mark_ready),
      .td_mark_ctx   (td_mark_ctx),
      .td_marker_done(td_marker_done),
      .td_ctx        (td_ctx),
      .td_tags_clear (td_tags_clear),
      .cmp_inb_open  (cmp_inb_open),
      .rsp_inb_open  (rsp_inb_open),
      .td_ntf_idle   (td_ntf_idle)
  );

  // Route events and clears to counters
  // Two sources can count at once.
  assign count_add[CNT_DB_REJECT*COUNT_ADD_W+:COUNT_ADD_W] = {1'b0, db_reject};
  assign count_add[CNT_LOCAL_ERR*COUNT_ADD_W+:COUNT_ADD_W] =
      {1'b0, req_err_valid} + {1'b0, trk_err_valid};
  assign count_add[CNT_NACK_TX*COUNT_ADD_W+:COUNT_ADD_W] = {1'b0, nack_tx} + {1'b0, rsp_nack_tx};
  assign count_add[CNT_NACK_RX*COUNT_ADD_W+:COUNT_ADD_W] = {1'b0, nack_rx_valid};
  assign count_add[CNT_STALE_DROP*COUNT_ADD_W+:COUNT_ADD_W] = {1'b0, stale_drop};
  assign count_add[CNT_LATE_DROP*COUNT_ADD_W+:COUNT_ADD_W] = {1'b0, late_drop};
  assign count_add[CNT_ABORT_RX*COUNT_ADD_W+:COUNT_ADD_W] = {1'b0, abort_rx};
  assign count_add[CNT_OVERFLOW*COUNT_ADD_W+:COUNT_ADD_W] = {1'b0, overflow};
  assign count_add[CNT_ACK_RX*COUNT_ADD_W+:COUNT_ADD_W] = {1'b0, ack_rx};
  assign count_add[CNT_NTF_ERR*COUNT_ADD_W+:COUNT_ADD_W] = {1'b0, ntf_err_valid};
  assign count_add[CNT_RECV_FULL*COUNT_ADD_W+:COUNT_ADD_W] = {1'b0, recv_full};

  // Decode counter clears
  integer n;
  always @* begin
    for (n = 0; n < COUNTERS; n = n + 1) begin
      count_clear[n] = wr_any && (wr_sel == SEL_COUNTER) && (wr_count_index == n[CNT_INDEX_W-1:0]);
    end
  end

  // Error counters and first error
  cw_reg_err #(
      .COUNTERS   (COUNTERS),
      .COUNT_ADD_W(COUNT_ADD_W)
  ) u_err (
      .clk          (clk),
      .rst_n        (rst_n),
      .count_add    (count_add),
      .count_clear  (count_clear),
      .count_value  (count_value),
      .req_err_valid(req_err_valid),
      .req_err_code (req_err_code),
      .req_err_ctx  (req_err_ctx),
      .req_err_node (req_err_node),
      .req_err_cmd  (req_err_cmd),
      .req_err_addr (req_err_addr),
      .trk_err_valid(trk_err_valid),
      .trk_err_code (trk_err_code),
      .trk_err_ctx  (trk_err_ctx),
      .trk_err_node (trk_err_node),
      .trk_err_cmd  (trk_err_cmd),
      .trk_err_addr (trk_err_addr),
      .nack_rx_valid(nack_rx_valid),
      .nack_rx_code (nack_rx_code),
      .nack_rx_ctx  (nack_rx_ctx),
      .nack_rx_node (nack_rx_node),
      .nack_rx_cmd  (nack_rx_cmd),
      .nack_rx_addr (nack_rx_addr),
      .ntf_err_valid(ntf_err_valid),
      .ntf_err_ctx  (ntf_err_ctx),
      .ntf_err_cmd  (ntf_err_cmd),
      .ntf_err_addr (ntf_err_addr),
      .err_clear    (err_clear),
      .err_info     (err_info),
      .err_node     (err_node),
      .err_addr_lo  (err_addr_lo),
      .err_addr_hi  (err_addr_hi)
  );

  // Context flags
  cw_reg_ctx u_ctx (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_en          (wr_valid && (wr_sel == SEL_CTX_CTRL)),
      .wr_ctx         (wr_addr[CTX_INDEX_LSB+:CW_CTX_W]),
      .wr_data        (wr_data),
      .wr_strb        (wr_strb[CTX_CTRL_STRB_W-1:0]),
      .rd_ctx         (rd_addr[CTX_INDEX_LSB+:CW_CTX_W]),
      .rd_ctrl        (rd_ctx_ctrl),
      .td_start       (td_start),
      .td_start_ctx   (td_command_ctx),
      .td_finish      (td_finish),
      .td_finish_ctx  (td_status_ctx),
      .ctx_enable     (ctx_enable),
      .ctx_priv       (ctx_priv),
      .ctx_teardown   (ctx_teardown),
      .ctx_incarnation(ctx_incarnation)
  );

  // Status words
  always @* begin
    status_value = {CW_REG_DATA_W{1'b0}};
    status_value[STATUS_TD_BIT] = td_busy;
    status_value[STATUS_INV_BIT] = inv_busy_seen;
    inv_status_value = {CW_REG_DATA_W{1'b0}};
    inv_status_value[BUSY_BIT] = inv_busy_seen;
    inv_status_value[DONE_BIT] = inv_done_reg;
    td_status_value = {CW_REG_DATA_W{1'b0}};
    td_status_value[BUSY_BIT] = td_busy;
    td_status_value[DONE_BIT] = td_done;
    td_status_value[TD_STATUS_CTX_LSB+:CW_CTX_W] = td_status_ctx;
  end

  // Select the read data
  // Write-only command registers read as zero.
  always @* begin
    case (rd_sel)
      SEL_ID:          rd_data = ID_VALUE;
      SEL_CTRL:        rd_data = ctrl_reg;
      SEL_NODE_ID:     rd_data = node_id_reg;
      SEL_STATUS:      rd_data = status_value;
      SEL_TIMEOUT:     rd_data = timeout_reg;
      SEL_VERSION:     rd_data = VERSION_VALUE;
      SEL_TT_BASE_LO:  rd_data = tt_base_lo_reg;
      SEL_TT_BASE_HI:  rd_data = tt_base_hi_reg;
      SEL_TT_SIZE:     rd_data = tt_size_reg;
      SEL_INV_PAGE_LO: rd_data = inv_page_lo_reg;
      SEL_INV_PAGE_HI: rd_data = inv_page_hi_reg;
      SEL_INV_STATUS:  rd_data = inv_status_value;
      SEL_TD_STATUS:   rd_data = td_status_value;
      SEL_MSI_ADDR_LO: rd_data = msi_addr_lo_reg;
      SEL_MSI_ADDR_HI: rd_data = msi_addr_hi_reg;
      SEL_COUNTER:     rd_data = count_value[rd_count_index*CW_REG_DATA_W+:CW_REG_DATA_W];
      SEL_ERR_INFO:    rd_data = err_info;
      SEL_ERR_NODE:    rd_data = err_node;
      SEL_ERR_ADDR_LO: rd_data = err_addr_lo;
      SEL_ERR_ADDR_HI: rd_data = err_addr_hi;
      SEL_CTX_CTRL:    rd_data = rd_ctx_ctrl;
      default:         rd_data = {CW_REG_DATA_W{1'b0}};
    endcase
  end

  // Signal the teardown start to the receive unit
  // The pulse waits a cycle for td_ctx to show the new context.
  reg td_begin_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      td_begin_reg <= 1'b0;
    end else begin
      td_begin_reg <= td_start;
    end
  end

  assign td_begin = td_begin_reg;

endmodule
