// Conwy-RMA engine top level

module cw_rma #(
    parameter integer DB_ID_W = 8,
    parameter integer PARTNER_REQ_FLITS = 64,
    parameter integer PARTNER_RSP_FLITS = 16
) (
    clk,
    rst_n,
    s_db_awid,
    s_db_awaddr,
    s_db_awlen,
    s_db_awsize,
    s_db_awburst,
    s_db_awvalid,
    s_db_awready,
    s_db_wdata,
    s_db_wstrb,
    s_db_wlast,
    s_db_wvalid,
    s_db_wready,
    s_db_bid,
    s_db_bresp,
    s_db_bvalid,
    s_db_bready,
    s_db_arid,
    s_db_araddr,
    s_db_arlen,
    s_db_arsize,
    s_db_arburst,
    s_db_arvalid,
    s_db_arready,
    s_db_rid,
    s_db_rdata,
    s_db_rresp,
    s_db_rlast,
    s_db_rvalid,
    s_db_rready,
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
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    m_net_valid,
    m_net_data,
    m_net_vc,
    m_net_head,
    m_net_tail,
    m_net_abort,
    s_net_credit_valid,
    s_net_credit_vc,
    s_net_valid,
    s_net_data,
    s_net_vc,
    s_net_head,
    s_net_tail,
    s_net_abort,
    m_net_credit_valid,
    m_net_credit_vc
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  // Doorbell AXI4 slave
  input wire [DB_ID_W-1:0] s_db_awid;
  input wire [CW_ADDR_W-1:0] s_db_awaddr;
  input wire [CW_AXI_LEN_W-1:0] s_db_awlen;
  input wire [CW_AXI_SIZE_W-1:0] s_db_awsize;
  input wire [CW_AXI_BURST_W-1:0] s_db_awburst;
  input wire s_db_awvalid;
  output wire s_db_awready;
  input wire [CW_BEAT_W-1:0] s_db_wdata;
  input wire [CW_STRB_W-1:0] s_db_wstrb;
  input wire s_db_wlast;
  input wire s_db_wvalid;
  output wire s_db_wready;
  output wire [DB_ID_W-1:0] s_db_bid;
  output wire [CW_AXI_RESP_W-1:0] s_db_bresp;
  output wire s_db_bvalid;
  input wire s_db_bready;
  input wire [DB_ID_W-1:0] s_db_arid;
  input wire [CW_ADDR_W-1:0] s_db_araddr;
  input wire [CW_AXI_LEN_W-1:0] s_db_arlen;
  input wire [CW_AXI_SIZE_W-1:0] s_db_arsize;
  input wire [CW_AXI_BURST_W-1:0] s_db_arburst;
  input wire s_db_arvalid;
  output wire s_db_arready;
  output wire [DB_ID_W-1:0] s_db_rid;
  output wire [CW_BEAT_W-1:0] s_db_rdata;
  output wire [CW_AXI_RESP_W-1:0] s_db_rresp;
  output wire s_db_rlast;
  output wire s_db_rvalid;
  input wire s_db_rready;

  // Register AXI4-Lite slave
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

  // Host AXI4 master
  output wire [CW_AXI_ID_W-1:0] m_axi_awid;
  output wire [CW_ADDR_W-1:0] m_axi_awaddr;
  output wire [CW_AXI_LEN_W-1:0] m_axi_awlen;
  output wire [CW_AXI_SIZE_W-1:0] m_axi_awsize;
  output wire [CW_AXI_BURST_W-1:0] m_axi_awburst;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [CW_BEAT_W-1:0] m_axi_wdata;
  output wire [CW_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [CW_AXI_ID_W-1:0] m_axi_bid;
  input wire [CW_AXI_RESP_W-1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire [CW_AXI_ID_W-1:0] m_axi_arid;
  output wire [CW_ADDR_W-1:0] m_axi_araddr;
  output wire [CW_AXI_LEN_W-1:0] m_axi_arlen;
  output wire [CW_AXI_SIZE_W-1:0] m_axi_arsize;
  output wire [CW_AXI_BURST_W-1:0] m_axi_arburst;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [CW_AXI_ID_W-1:0] m_axi_rid;
  input wire [CW_BEAT_W-1:0] m_axi_rdata;
  input wire [CW_AXI_RESP_W-1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // Network egress
  output wire m_net_valid;
  output wire [CW_BEAT_W-1:0] m_net_data;
  output wire m_net_vc;
  output wire m_net_head;
  output wire m_net_tail;
  output wire m_net_abort;
  input wire s_net_credit_valid;
  input wire s_net_credit_vc;

  // Network ingress
  input wire s_net_valid;
  input wire [CW_BEAT_W-1:0] s_net_data;
  input wire s_net_vc;
  input wire s_net_head;
  input wire s_net_tail;
  input wire s_net_abort;
  output wire m_net_credit_valid;
  output wire m_net_credit_vc;

  localparam integer READ_CLIENTS = CW_RD_CLIENTS;
  localparam integer WRITE_CLIENTS = CW_WR_CLIENTS;
  localparam integer XLAT_CLIENTS = CW_TLB_CLIENTS;
  localparam integer NTF_SOURCES = CW_NTF_SRCS;

  // Context state and configuration
  wire [                   CW_NODE_W-1:0] node_id;
  wire                                    global_enable;
  wire [                  CW_NUM_CTX-1:0] ctx_enable;
  wire [                  CW_NUM_CTX-1:0] ctx_priv;
  wire [                  CW_NUM_CTX-1:0] ctx_teardown;
  wire [         CW_NUM_CTX*CW_INC_W-1:0] ctx_incarnation;
  wire [                    CW_TMO_W-1:0] timeout;
  wire [                   CW_ADDR_W-1:0] tt_base;
  wire [                CW_TT_SIZE_W-1:0] tt_size;
  wire [                   CW_ADDR_W-1:0] msi_addr;

  // Translation clients, invalidation
  wire [                XLAT_CLIENTS-1:0] lk_valid;
  wire [                XLAT_CLIENTS-1:0] lk_ready;
  wire [  XLAT_CLIENTS*CW_PAGE_NUM_W-1:0] lk_page;
  wire [       XLAT_CLIENTS*CW_CTX_W-1:0] lk_ctx;
  wire [                XLAT_CLIENTS-1:0] lk_read;
  wire [                XLAT_CLIENTS-1:0] lk_write;
  wire [                XLAT_CLIENTS-1:0] res_valid;
  wire [                XLAT_CLIENTS-1:0] res_ready;
  wire [     XLAT_CLIENTS*CW_FRAME_W-1:0] res_frame;
  wire [                XLAT_CLIENTS-1:0] res_fault;
  wire [                XLAT_CLIENTS-1:0] res_epoch;
  wire [                XLAT_CLIENTS-1:0] rel_valid;
  wire [                XLAT_CLIENTS-1:0] rel_epoch;
  wire                                    inv_valid;
  wire [               CW_INV_KIND_W-1:0] inv_kind;
  wire [                    CW_CTX_W-1:0] inv_ctx;
  wire [               CW_PAGE_NUM_W-1:0] inv_page;
  wire                                    inv_busy;
  wire                                    inv_done;

  // Notification requests and ring operations
  wire [                 NTF_SOURCES-1:0] ntf_valid;
  wire [                 NTF_SOURCES-1:0] ntf_ready;
  wire [        NTF_SOURCES*CW_CTX_W-1:0] ntf_ctx;
  wire [                 NTF_SOURCES-1:0] ntf_irq;
  wire [         NTF_SOURCES*CW_NE_W-1:0] ntf_entry;
  wire                                    rop_valid;
  wire                                    rop_ready;
  wire                                    rop_write;
  wire [                    CW_CTX_W-1:0] rop_ctx;
  wire [              CW_ROP_INDEX_W-1:0] rop_index;
  wire [               CW_REG_DATA_W-1:0] rop_wdata;
  wire [               CW_REG_STRB_W-1:0] rop_wstrb;
  wire                                    rop_done;
  wire [               CW_REG_DATA_W-1:0] rop_rdata;
  wire                                    ntf_overflow;
  wire                                    ntf_err_valid;
  wire [                    CW_CTX_W-1:0] ntf_err_ctx;
  wire [                    CW_CMD_W-1:0] ntf_err_cmd;
  wire [                   CW_ADDR_W-1:0] ntf_err_addr;

  // Remote management accesses
  wire                                    mw_valid;
  wire                                    mw_ready;
  wire [               CW_REG_ADDR_W-1:0] mw_addr;
  wire [               CW_REG_DATA_W-1:0] mw_data;
  wire [               CW_REG_STRB_W-1:0] mw_strb;
  wire                                    mw_done;
  wire                                    mw_err;
  wire                                    mr_valid;
  wire                                    mr_ready;
  wire [               CW_REG_ADDR_W-1:0] mr_addr;
  wire                                    mr_done;
  wire [               CW_REG_DATA_W-1:0] mr_data;
  wire                                    mr_err;

  // Teardown
  wire                                    td_mark_valid;
  wire                                    td_mark_ready;
  wire [                    CW_CTX_W-1:0] td_mark_ctx;
  wire                                    td_marker_done;
  wire [                    CW_CTX_W-1:0] td_ctx;
  wire                                    td_tags_clear;
  wire                                    td_ntf_idle;
  wire                                    inb_epoch;
  wire [               CW_INB_EPOCHS-1:0] cmp_inb_open;
  wire [               CW_INB_EPOCHS-1:0] rsp_inb_open;

  // Doorbell to command queue, reservations counted in entries
  wire                                    cmdq_space;
  wire                                    cmdq_space_send;
  wire [                               2:0] cmdq_reserve;
  wire [                               2:0] cmdq_release;
  wire                                    db_cmd_valid;
  wire [                     CW_CQ_W-1:0] db_cmd_data;
  wire                                    db_reject;

  // Command queue to requester
  wire                                    cq_cmd_valid;
  wire                                    cq_cmd_ready;
  wire [                     CW_CQ_W-1:0] cq_cmd_data;

  // AXI master read clients
  wire [                READ_CLIENTS-1:0] rd_req_valid;
  wire [                READ_CLIENTS-1:0] rd_req_ready;
  wire [      READ_CLIENTS*CW_ADDR_W-1:0] rd_req_addr;
  wire [   READ_CLIENTS*CW_AXI_LEN_W-1:0] rd_req_len;
  wire [    READ_CLIENTS*CW_RD_TAG_W-1:0] rd_req_tag;
  wire [                READ_CLIENTS-1:0] rd_ret_valid;
  wire [                   CW_BEAT_W-1:0] rd_ret_data;
  wire [               CW_AXI_RESP_W-1:0] rd_ret_resp;
  wire                                    rd_ret_last;
  wire [                 CW_RD_TAG_W-1:0] rd_ret_tag;

  // AXI master write clients
  wire [               WRITE_CLIENTS-1:0] wr_aw_valid;
  wire [               WRITE_CLIENTS-1:0] wr_aw_ready;
  wire [     WRITE_CLIENTS*CW_ADDR_W-1:0] wr_aw_addr;
  wire [  WRITE_CLIENTS*CW_AXI_LEN_W-1:0] wr_aw_len;
  wire [WRITE_CLIENTS*CW_WR_SUB_ID_W-1:0] wr_aw_id;
  wire [               WRITE_CLIENTS-1:0] wr_w_valid;
  wire [               WRITE_CLIENTS-1:0] wr_w_ready;
  wire [     WRITE_CLIENTS*CW_BEAT_W-1:0] wr_w_data;
  wire [     WRITE_CLIENTS*CW_STRB_W-1:0] wr_w_strb;
  wire [               WRITE_CLIENTS-1:0] wr_w_last;
  wire [               WRITE_CLIENTS-1:0] wr_b_valid;
  wire [              CW_WR_SUB_ID_W-1:0] wr_b_id;
  wire [               CW_AXI_RESP_W-1:0] wr_b_resp;

  // Requester packets
  wire                                    req_pkt_valid;
  wire                                    req_pkt_ready;
  wire [                   CW_BEAT_W-1:0] req_pkt_data;
  wire                                    req_pkt_head;
  wire                                    req_pkt_tail;
  wire                                    req_pkt_abort;

  // Completer packets
  wire                                    cmp_pkt_valid;
  wire                                    cmp_pkt_ready;
  wire [                   CW_BEAT_W-1:0] cmp_pkt_data;
  wire                                    cmp_pkt_head;
  wire                                    cmp_pkt_tail;
  wire                                    cmp_pkt_abort;

  // Request VC ingress
  wire                                    mon_req_valid;
  wire [                   CW_BEAT_W-1:0] mon_req_data;
  wire                                    mon_req_head;
  wire                                    mon_req_tail;
  wire                                    mon_req_abort;
  wire                                    in_cmpreq_valid;
  wire                                    in_cmpreq_ready;
  wire [                   CW_BEAT_W-1:0] in_cmpreq_data;
  wire                                    in_cmpreq_head;
  wire                                    in_cmpreq_tail;
  wire                                    in_cmpreq_abort;
  wire                                    in_rspreq_valid;
  wire                                    in_rspreq_ready;
  wire [                   CW_BEAT_W-1:0] in_rspreq_data;
  wire                                    in_rspreq_head;
  wire                                    in_rspreq_tail;
  wire                                    in_rspreq_abort;

  // Responder packets
  wire                                    rsp_pkt_valid;
  wire                                    rsp_pkt_ready;
  wire [                   CW_BEAT_W-1:0] rsp_pkt_data;
  wire                                    rsp_pkt_head;
  wire                                    rsp_pkt_tail;
  wire                                    rsp_pkt_abort;

  // Response VC monitor
  wire                                    mon_rsp_valid;
  wire                                    mon_rsp_head;
  wire                                    mon_rsp_tail;
  wire                                    mon_rsp_abort;

  // Response VC ingress
  wire                                    in_cmprsp_valid;
  wire                                    in_cmprsp_ready;
  wire [                   CW_BEAT_W-1:0] in_cmprsp_data;
  wire                                    in_cmprsp_head;
  wire                                    in_cmprsp_tail;
  wire                                    in_cmprsp_abort;

  // Error and event reports
  wire                                    req_err_valid;
  wire [                    CW_ERR_W-1:0] req_err_code;
  wire [                    CW_CTX_W-1:0] req_err_ctx;
  wire [                   CW_NODE_W-1:0] req_err_node;
  wire [                    CW_CMD_W-1:0] req_err_cmd;
  wire [                   CW_ADDR_W-1:0] req_err_addr;
  wire                                    nack_rx_valid;
  wire [                    CW_ERR_W-1:0] nack_rx_code;
  wire [                    CW_CTX_W-1:0] nack_rx_ctx;
  wire [                   CW_NODE_W-1:0] nack_rx_node;
  wire [                    CW_CMD_W-1:0] nack_rx_cmd;
  wire [                   CW_ADDR_W-1:0] nack_rx_addr;
  wire                                    nack_tx;
  wire                                    rsp_nack_tx;
  wire                                    ack_rx;
  wire                                    stale_drop;
  wire                                    late_drop;
  wire                                    abort_rx;
  wire                                    trk_err_valid;
  wire [                    CW_ERR_W-1:0] trk_err_code;
  wire [                    CW_CTX_W-1:0] trk_err_ctx;
  wire [                   CW_NODE_W-1:0] trk_err_node;
  wire [                    CW_CMD_W-1:0] trk_err_cmd;
  wire [                   CW_ADDR_W-1:0] trk_err_addr;

  // Get tags
  wire                                    tag_avail;
  wire [                    CW_TAG_W-1:0] tag_id;
  wire [                    CW_GEN_W-1:0] tag_gen;
  wire                                    tag_take;
  wire [                    CW_CTX_W-1:0] tag_ctx;
  wire [                    CW_CMD_W-1:0] tag_cmd;
  wire [                   CW_NODE_W-1:0] tag_node;
  wire [                    CW_CTX_W-1:0] tag_peer_ctx;
  wire [                   CW_ADDR_W-1:0] tag_addr;
  wire [                    CW_LEN_W-1:0] tag_len;
  wire [                   CW_WORD_W-1:0] tag_msg;
  wire                                    tag_irq;
  wire                                    tag_bypass;
  wire [                 CW_NTF_EN_W-1:0] tag_ntf_en;
  wire                                    tag_sent_valid;
  wire [                    CW_TAG_W-1:0] tag_sent_tag;
  wire [                 CW_NUM_TAGS-1:0] tag_busy;

  // Response lane claims and completions
  wire                                    clm_valid;
  wire [               CW_CLM_KIND_W-1:0] clm_kind;
  wire [                    CW_TAG_W-1:0] clm_tag;
  wire [                    CW_GEN_W-1:0] clm_gen;
  wire [                    CW_ERR_W-1:0] clm_err;
  wire [                   CW_WORD_W-1:0] clm_value;
  wire [                    CW_OFS_W-1:0] clm_ofs;
  wire                                    clm_res_valid;
  wire                                    clm_res_ok;
  wire [                   CW_ADDR_W-1:0] clm_res_addr;
  wire [                    CW_CTX_W-1:0] clm_res_ctx;
  wire                                    clm_res_bypass;
  wire                                    wdone_valid;
  wire [                    CW_TAG_W-1:0] wdone_tag;
  wire [                    CW_GEN_W-1:0] wdone_gen;
  wire [                    CW_LEN_W-1:0] wdone_bytes;
  wire [                    CW_ERR_W-1:0] wdone_err;

  // Receive slots, record writes and receive-ring register operations
  wire                                    slot_valid;
  wire                                    slot_ready;
  wire [                    CW_CTX_W-1:0] slot_ctx;
  wire                                    ans_valid;
  wire [                    CW_ERR_W-1:0] ans_code;
  wire [                   CW_ADDR_W-1:0] ans_addr;
  wire [                CW_NE_SLOT_W-1:0] ans_slot;
  wire                                    ans_phase;
  wire                                    ntf_cmp_rec;
  wire [                   CW_ADDR_W-1:0] ntf_cmp_rec_addr;
  wire                                    recb_valid;
  wire [                    CW_CTX_W-1:0] recb_ctx;
  wire                                    rcvop_valid;
  wire                                    rcvop_ready;
  wire                                    rcvop_write;
  wire [                    CW_CTX_W-1:0] rcvop_ctx;
  wire [            CW_RCVOP_INDEX_W-1:0] rcvop_index;
  wire [               CW_REG_DATA_W-1:0] rcvop_wdata;
  wire [               CW_REG_STRB_W-1:0] rcvop_wstrb;
  wire                                    rcvop_done;
  wire [               CW_REG_DATA_W-1:0] rcvop_rdata;
  wire                                    td_start;
  wire                                    recv_full;

  // Get tracker notifications
  wire                                    ntf_trk_valid;
  wire [                    CW_CTX_W-1:0] ntf_trk_ctx;
  wire                                    ntf_trk_irq;
  wire [                     CW_NE_W-1:0] ntf_trk_entry;
  wire                                    ntf_trk_ready;

  // Completer write lanes ahead of the hazard gate (indexed as cw_awblock)
  localparam integer GATE_LANES = CW_RSP_CMP_CLIENTS;
  localparam integer GATE_REQ = 0;
  localparam integer GATE_RSP = 1;

  wire [             GATE_LANES-1:0] lane_awvalid;
  wire [             GATE_LANES-1:0] lane_awready;
  wire [   GATE_LANES*CW_ADDR_W-1:0] lane_awaddr;
  wire [GATE_LANES*CW_AXI_LEN_W-1:0] lane_awlen;
  wire [             GATE_LANES-1:0] cw_awblock;
  wire [             GATE_LANES-1:0] cw_awfire;
  wire [             GATE_LANES-1:0] cw_bvalid;

  // Register file and context control
  cw_reg u_reg (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_reg_awaddr   (s_reg_awaddr),
      .s_reg_awvalid  (s_reg_awvalid),
      .s_reg_awready  (s_reg_awready),
      .s_reg_wdata    (s_reg_wdata),
      .s_reg_wstrb    (s_reg_wstrb),
      .s_reg_wvalid   (s_reg_wvalid),
      .s_reg_wready   (s_reg_wready),
      .s_reg_bresp    (s_reg_bresp),
      .s_reg_bvalid   (s_reg_bvalid),
      .s_reg_bready   (s_reg_bready),
      .s_reg_araddr   (s_reg_araddr),
      .s_reg_arvalid  (s_reg_arvalid),
      .s_reg_arready  (s_reg_arready),
      .s_reg_rdata    (s_reg_rdata),
      .s_reg_rresp    (s_reg_rresp),
      .s_reg_rvalid   (s_reg_rvalid),
      .s_reg_rready   (s_reg_rready),
      .node_id        (node_id),
      .global_enable  (global_enable),
      .ctx_enable     (ctx_enable),
      .ctx_priv       (ctx_priv),
      .ctx_teardown   (ctx_teardown),
      .ctx_incarnation(ctx_incarnation),
      .timeout        (timeout),
      .tt_base        (tt_base),
      .tt_size        (tt_size),
      .msi_addr       (msi_addr),
      .m_inv_valid    (inv_valid),
      .m_inv_kind     (inv_kind),
      .m_inv_ctx      (inv_ctx),
      .m_inv_page     (inv_page),
      .inv_busy       (inv_busy),
      .inv_done       (inv_done),
      .m_rop_valid    (rop_valid),
      .m_rop_ready    (rop_ready),
      .m_rop_write    (rop_write),
      .m_rop_ctx      (rop_ctx),
      .m_rop_index    (rop_index),
      .m_rop_wdata    (rop_wdata),
      .m_rop_wstrb    (rop_wstrb),
      .s_rop_valid    (rop_done),
      .s_rop_rdata    (rop_rdata),
      .m_rcvop_valid  (rcvop_valid),
      .m_rcvop_ready  (rcvop_ready),
      .m_rcvop_write  (rcvop_write),
      .m_rcvop_ctx    (rcvop_ctx),
      .m_rcvop_index  (rcvop_index),
      .m_rcvop_wdata  (rcvop_wdata),
      .m_rcvop_wstrb  (rcvop_wstrb),
      .s_rcvop_valid  (rcvop_done),
      .s_rcvop_rdata  (rcvop_rdata),
      .recv_full      (recv_full),
      .overflow       (ntf_overflow),
      .ntf_err_valid  (ntf_err_valid),
      .ntf_err_ctx    (ntf_err_ctx),
      .ntf_err_cmd    (ntf_err_cmd),
      .ntf_err_addr   (ntf_err_addr),
      .s_mw_valid     (mw_valid),
      .s_mw_ready     (mw_ready),
      .s_mw_addr      (mw_addr),
      .s_mw_data      (mw_data),
      .s_mw_strb      (mw_strb),
      .m_mw_done      (mw_done),
      .m_mw_err       (mw_err),
      .s_mr_valid     (mr_valid),
      .s_mr_ready     (mr_ready),
      .s_mr_addr      (mr_addr),
      .m_mr_valid     (mr_done),
      .m_mr_data      (mr_data),
      .m_mr_err       (mr_err),
      .td_mark_valid  (td_mark_valid),
      .td_mark_ready  (td_mark_ready),
      .td_mark_ctx    (td_mark_ctx),
      .td_marker_done (td_marker_done),
      .td_ctx         (td_ctx),
      .td_begin       (td_start),
      .td_tags_clear  (td_tags_clear),
      .inb_epoch      (inb_epoch),
      .cmp_inb_open   (cmp_inb_open),
      .rsp_inb_open   (rsp_inb_open),
      .td_ntf_idle    (td_ntf_idle),
      .db_reject      (db_reject),
      .req_err_valid  (req_err_valid),
      .req_err_code   (req_err_code),
      .req_err_ctx    (req_err_ctx),
      .req_err_node   (req_err_node),
      .req_err_cmd    (req_err_cmd),
      .req_err_addr   (req_err_addr),
      .trk_err_valid  (trk_err_valid),
      .trk_err_code   (trk_err_code),
      .trk_err_ctx    (trk_err_ctx),
      .trk_err_node   (trk_err_node),
      .trk_err_cmd    (trk_err_cmd),
      .trk_err_addr   (trk_err_addr),
      .nack_rx_valid  (nack_rx_valid),
      .nack_rx_code   (nack_rx_code),
      .nack_rx_ctx    (nack_rx_ctx),
      .nack_rx_node   (nack_rx_node),
      .nack_rx_cmd    (nack_rx_cmd),
      .nack_rx_addr   (nack_rx_addr),
      .nack_tx        (nack_tx),
      .rsp_nack_tx    (rsp_nack_tx),
      .late_drop      (late_drop),
      .ack_rx         (ack_rx),
      .stale_drop     (stale_drop),
      .abort_rx       (abort_rx)
  );

  // Doorbell decoder
  cw_db #(
      .DB_ID_W(DB_ID_W)
  ) u_db (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_db_awid    (s_db_awid),
      .s_db_awaddr  (s_db_awaddr),
      .s_db_awlen   (s_db_awlen),
      .s_db_awsize  (s_db_awsize),
      .s_db_awburst (s_db_awburst),
      .s_db_awvalid (s_db_awvalid),
      .s_db_awready (s_db_awready),
      .s_db_wdata   (s_db_wdata),
      .s_db_wstrb   (s_db_wstrb),
      .s_db_wlast   (s_db_wlast),
      .s_db_wvalid  (s_db_wvalid),
      .s_db_wready  (s_db_wready),
      .s_db_bid     (s_db_bid),
      .s_db_bresp   (s_db_bresp),
      .s_db_bvalid  (s_db_bvalid),
      .s_db_bready  (s_db_bready),
      .s_db_arid    (s_db_arid),
      .s_db_araddr  (s_db_araddr),
      .s_db_arlen   (s_db_arlen),
      .s_db_arsize  (s_db_arsize),
      .s_db_arburst (s_db_arburst),
      .s_db_arvalid (s_db_arvalid),
      .s_db_arready (s_db_arready),
      .s_db_rid     (s_db_rid),
      .s_db_rdata   (s_db_rdata),
      .s_db_rresp   (s_db_rresp),
      .s_db_rlast   (s_db_rlast),
      .s_db_rvalid  (s_db_rvalid),
      .s_db_rready  (s_db_rready),
      .global_enable(global_enable),
      .ctx_enable   (ctx_enable),
      .ctx_priv     (ctx_priv),
      .ctx_teardown (ctx_teardown),
      .cmdq_space   (cmdq_space),
      .cmdq_space_send(cmdq_space_send),
      .cmdq_reserve (cmdq_reserve),
      .cmdq_release (cmdq_release),
      .td_mark_valid(td_mark_valid),
      .td_mark_ready(td_mark_ready),
      .td_mark_ctx  (td_mark_ctx),
      .m_cmd_valid  (db_cmd_valid),
      .m_cmd_data   (db_cmd_data),
      .reject       (db_reject)
  );

  // Command queue
  cw_cmdq u_cmdq (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_reserve  (cmdq_reserve),
      .s_release  (cmdq_release),
      .s_space    (cmdq_space),
      .s_space_send(cmdq_space_send),
      .s_cmd_valid(db_cmd_valid),
      .s_cmd_data (db_cmd_data),
      .m_cmd_valid(cq_cmd_valid),
      .m_cmd_ready(cq_cmd_ready),
      .m_cmd_data (cq_cmd_data)
  );

  // Requester
  cw_req u_req (
      .clk            (clk),
      .rst_n          (rst_n),
      .node_id        (node_id),
      .ctx_priv       (ctx_priv),
      .ctx_incarnation(ctx_incarnation),
      .ctx_teardown   (ctx_teardown),
      .s_cmd_valid    (cq_cmd_valid),
      .s_cmd_ready    (cq_cmd_ready),
      .s_cmd_data     (cq_cmd_data),
      .m_rd_valid     (rd_req_valid[CW_RD_CLIENT_REQ]),
      .m_rd_ready     (rd_req_ready[CW_RD_CLIENT_REQ]),
      .m_rd_addr      (rd_req_addr[CW_RD_CLIENT_REQ*CW_ADDR_W+:CW_ADDR_W]),
      .m_rd_len       (rd_req_len[CW_RD_CLIENT_REQ*CW_AXI_LEN_W+:CW_AXI_LEN_W]),
      .m_rd_tag       (rd_req_tag[CW_RD_CLIENT_REQ*CW_RD_TAG_W+:CW_RD_TAG_W]),
      .s_rd_valid     (rd_ret_valid[CW_RD_CLIENT_REQ]),
      .s_rd_data      (rd_ret_data),
      .s_rd_resp      (rd_ret_resp),
      .s_rd_last      (rd_ret_last),
      .s_rd_tag       (rd_ret_tag),
      .m_pkt_valid    (req_pkt_valid),
      .m_pkt_ready    (req_pkt_ready),
      .m_pkt_data     (req_pkt_data),
      .m_pkt_head     (req_pkt_head),
      .m_pkt_tail     (req_pkt_tail),
      .m_pkt_abort    (req_pkt_abort),
      .tag_avail      (tag_avail),
      .tag_id         (tag_id),
      .tag_gen        (tag_gen),
      .tag_take       (tag_take),
      .tag_ctx        (tag_ctx),
      .tag_cmd        (tag_cmd),
      .tag_node       (tag_node),
      .tag_peer_ctx   (tag_peer_ctx),
      .tag_addr       (tag_addr),
      .tag_len        (tag_len),
      .tag_msg        (tag_msg),
      .tag_irq        (tag_irq),
      .tag_bypass     (tag_bypass),
      .tag_ntf_en     (tag_ntf_en),
      .tag_sent_valid (tag_sent_valid),
      .tag_sent_tag   (tag_sent_tag),
      .m_lk_valid     (lk_valid[CW_TLB_CLIENT_REQ]),
      .m_lk_ready     (lk_ready[CW_TLB_CLIENT_REQ]),
      .m_lk_page      (lk_page[CW_TLB_CLIENT_REQ*CW_PAGE_NUM_W+:CW_PAGE_NUM_W]),
      .m_lk_ctx       (lk_ctx[CW_TLB_CLIENT_REQ*CW_CTX_W+:CW_CTX_W]),
      .m_lk_read      (lk_read[CW_TLB_CLIENT_REQ]),
      .m_lk_write     (lk_write[CW_TLB_CLIENT_REQ]),
      .s_res_valid    (res_valid[CW_TLB_CLIENT_REQ]),
      .s_res_ready    (res_ready[CW_TLB_CLIENT_REQ]),
      .s_res_frame    (res_frame[CW_TLB_CLIENT_REQ*CW_FRAME_W+:CW_FRAME_W]),
      .s_res_fault    (res_fault[CW_TLB_CLIENT_REQ]),
      .s_res_epoch    (res_epoch[CW_TLB_CLIENT_REQ]),
      .m_rel_valid    (rel_valid[CW_TLB_CLIENT_REQ]),
      .m_rel_epoch    (rel_epoch[CW_TLB_CLIENT_REQ]),
      .m_ntf_valid    (ntf_valid[CW_NTF_SRC_REQ]),
      .m_ntf_ready    (ntf_ready[CW_NTF_SRC_REQ]),
      .m_ntf_ctx      (ntf_ctx[CW_NTF_SRC_REQ*CW_CTX_W+:CW_CTX_W]),
      .m_ntf_irq      (ntf_irq[CW_NTF_SRC_REQ]),
      .m_ntf_entry    (ntf_entry[CW_NTF_SRC_REQ*CW_NE_W+:CW_NE_W]),
      .td_marker_done (td_marker_done),
      .err_valid      (req_err_valid),
      .err_code       (req_err_code),
      .err_ctx        (req_err_ctx),
      .err_node       (req_err_node),
      .err_cmd        (req_err_cmd),
      .err_addr       (req_err_addr)
  );

  // Network port
  cw_net #(
      .PARTNER_REQ_FLITS(PARTNER_REQ_FLITS),
      .PARTNER_RSP_FLITS(PARTNER_RSP_FLITS)
  ) u_net (
      .clk               (clk),
      .rst_n             (rst_n),
      .m_net_valid       (m_net_valid),
      .m_net_data        (m_net_data),
      .m_net_vc          (m_net_vc),
      .m_net_head        (m_net_head),
      .m_net_tail        (m_net_tail),
      .m_net_abort       (m_net_abort),
      .s_net_credit_valid(s_net_credit_valid),
      .s_net_credit_vc   (s_net_credit_vc),
      .s_net_valid       (s_net_valid),
      .s_net_data        (s_net_data),
      .s_net_vc          (s_net_vc),
      .s_net_head        (s_net_head),
      .s_net_tail        (s_net_tail),
      .s_net_abort       (s_net_abort),
      .m_net_credit_valid(m_net_credit_valid),
      .m_net_credit_vc   (m_net_credit_vc),
      .s_req_valid       (req_pkt_valid),
      .s_req_ready       (req_pkt_ready),
      .s_req_data        (req_pkt_data),
      .s_req_head        (req_pkt_head),
      .s_req_tail        (req_pkt_tail),
      .s_req_abort       (req_pkt_abort),
      .s_cmp_valid       (cmp_pkt_valid),
      .s_cmp_ready       (cmp_pkt_ready),
      .s_cmp_data        (cmp_pkt_data),
      .s_cmp_head        (cmp_pkt_head),
      .s_cmp_tail        (cmp_pkt_tail),
      .s_cmp_abort       (cmp_pkt_abort),
      .s_rsp_valid       (rsp_pkt_valid),
      .s_rsp_ready       (rsp_pkt_ready),
      .s_rsp_data        (rsp_pkt_data),
      .s_rsp_head        (rsp_pkt_head),
      .s_rsp_tail        (rsp_pkt_tail),
      .s_rsp_abort       (rsp_pkt_abort),
      .mon_req_valid     (mon_req_valid),
      .mon_req_data      (mon_req_data),
      .mon_req_head      (mon_req_head),
      .mon_req_tail      (mon_req_tail),
      .mon_req_abort     (mon_req_abort),
      .mon_rsp_valid     (mon_rsp_valid),
      .mon_rsp_head      (mon_rsp_head),
      .mon_rsp_tail      (mon_rsp_tail),
      .mon_rsp_abort     (mon_rsp_abort),
      .m_cmpreq_valid    (in_cmpreq_valid),
      .m_cmpreq_ready    (in_cmpreq_ready),
      .m_cmpreq_data     (in_cmpreq_data),
      .m_cmpreq_head     (in_cmpreq_head),
      .m_cmpreq_tail     (in_cmpreq_tail),
      .m_cmpreq_abort    (in_cmpreq_abort),
      .m_rspreq_valid    (in_rspreq_valid),
      .m_rspreq_ready    (in_rspreq_ready),
      .m_rspreq_data     (in_rspreq_data),
      .m_rspreq_head     (in_rspreq_head),
      .m_rspreq_tail     (in_rspreq_tail),
      .m_rspreq_abort    (in_rspreq_abort),
      .m_cmprsp_valid    (in_cmprsp_valid),
      .m_cmprsp_ready    (in_cmprsp_ready),
      .m_cmprsp_data     (in_cmprsp_data),
      .m_cmprsp_head     (in_cmprsp_head),
      .m_cmprsp_tail     (in_cmprsp_tail),
      .m_cmprsp_abort    (in_cmprsp_abort),
      .abort_rx          (abort_rx)
  );

  // Completer
  cw_cmp u_cmp (
      .clk             (clk),
      .rst_n           (rst_n),
      .node_id         (node_id),
      .global_enable   (global_enable),
      .ctx_enable      (ctx_enable),
      .ctx_priv        (ctx_priv),
      .ctx_incarnation (ctx_incarnation),
      .ctx_teardown    (ctx_teardown),
      .mon_req_valid   (mon_req_valid),
      .mon_req_data    (mon_req_data),
      .mon_req_head    (mon_req_head),
      .mon_req_tail    (mon_req_tail),
      .mon_req_abort   (mon_req_abort),
      .mon_rsp_valid   (mon_rsp_valid),
      .mon_rsp_head    (mon_rsp_head),
      .mon_rsp_tail    (mon_rsp_tail),
      .mon_rsp_abort   (mon_rsp_abort),
      .s_req_valid     (in_cmpreq_valid),
      .s_req_ready     (in_cmpreq_ready),
      .s_req_data      (in_cmpreq_data),
      .s_req_head      (in_cmpreq_head),
      .s_req_tail      (in_cmpreq_tail),
      .s_req_abort     (in_cmpreq_abort),
      .s_rsp_valid     (in_cmprsp_valid),
      .s_rsp_ready     (in_cmprsp_ready),
      .s_rsp_data      (in_cmprsp_data),
      .s_rsp_head      (in_cmprsp_head),
      .s_rsp_tail      (in_cmprsp_tail),
      .s_rsp_abort     (in_cmprsp_abort),
      .m_wr_awvalid    (lane_awvalid[GATE_REQ]),
      .m_wr_awready    (lane_awready[GATE_REQ]),
      .m_wr_awaddr     (lane_awaddr[GATE_REQ*CW_ADDR_W+:CW_ADDR_W]),
      .m_wr_awlen      (lane_awlen[GATE_REQ*CW_AXI_LEN_W+:CW_AXI_LEN_W]),
      .m_wr_awid       (wr_aw_id[CW_WR_CLIENT_CMP_REQ*CW_WR_SUB_ID_W+:CW_WR_SUB_ID_W]),
      .m_wr_wvalid     (wr_w_valid[CW_WR_CLIENT_CMP_REQ]),
      .m_wr_wready     (wr_w_ready[CW_WR_CLIENT_CMP_REQ]),
      .m_wr_wdata      (wr_w_data[CW_WR_CLIENT_CMP_REQ*CW_BEAT_W+:CW_BEAT_W]),
      .m_wr_wstrb      (wr_w_strb[CW_WR_CLIENT_CMP_REQ*CW_STRB_W+:CW_STRB_W]),
      .m_wr_wlast      (wr_w_last[CW_WR_CLIENT_CMP_REQ]),
      .s_wr_bvalid     (wr_b_valid[CW_WR_CLIENT_CMP_REQ]),
      .s_wr_bid        (wr_b_id),
      .s_wr_bresp      (wr_b_resp),
      .m_rw_awvalid    (lane_awvalid[GATE_RSP]),
      .m_rw_awready    (lane_awready[GATE_RSP]),
      .m_rw_awaddr     (lane_awaddr[GATE_RSP*CW_ADDR_W+:CW_ADDR_W]),
      .m_rw_awlen      (lane_awlen[GATE_RSP*CW_AXI_LEN_W+:CW_AXI_LEN_W]),
      .m_rw_awid       (wr_aw_id[CW_WR_CLIENT_CMP_RSP*CW_WR_SUB_ID_W+:CW_WR_SUB_ID_W]),
      .m_rw_wvalid     (wr_w_valid[CW_WR_CLIENT_CMP_RSP]),
      .m_rw_wready     (wr_w_ready[CW_WR_CLIENT_CMP_RSP]),
      .m_rw_wdata      (wr_w_data[CW_WR_CLIENT_CMP_RSP*CW_BEAT_W+:CW_BEAT_W]),
      .m_rw_wstrb      (wr_w_strb[CW_WR_CLIENT_CMP_RSP*CW_STRB_W+:CW_STRB_W]),
      .m_rw_wlast      (wr_w_last[CW_WR_CLIENT_CMP_RSP]),
      .s_rw_bvalid     (wr_b_valid[CW_WR_CLIENT_CMP_RSP]),
      .s_rw_bid        (wr_b_id),
      .s_rw_bresp      (wr_b_resp),
      .m_clm_valid     (clm_valid),
      .m_clm_kind      (clm_kind),
      .m_clm_tag       (clm_tag),
      .m_clm_gen       (clm_gen),
      .m_clm_err       (clm_err),
      .m_clm_value     (clm_value),
      .m_clm_ofs       (clm_ofs),
      .s_clm_res_valid (clm_res_valid),
      .s_clm_res_ok    (clm_res_ok),
      .s_clm_res_addr  (clm_res_addr),
      .s_clm_res_ctx   (clm_res_ctx),
      .s_clm_res_bypass(clm_res_bypass),
      .m_wdone_valid   (wdone_valid),
      .m_wdone_tag     (wdone_tag),
      .m_wdone_gen     (wdone_gen),
      .m_wdone_bytes   (wdone_bytes),
      .m_wdone_err     (wdone_err),
      .late_drop       (late_drop),
      .m_pkt_valid     (cmp_pkt_valid),
      .m_pkt_ready     (cmp_pkt_ready),
      .m_pkt_data      (cmp_pkt_data),
      .m_pkt_head      (cmp_pkt_head),
      .m_pkt_tail      (cmp_pkt_tail),
      .m_pkt_abort     (cmp_pkt_abort),
      .nack_tx         (nack_tx),
      .ack_rx          (ack_rx),
      .stale_drop      (stale_drop),
      .nack_rx_valid   (nack_rx_valid),
      .nack_rx_code    (nack_rx_code),
      .nack_rx_ctx     (nack_rx_ctx),
      .nack_rx_node    (nack_rx_node),
      .nack_rx_cmd     (nack_rx_cmd),
      .nack_rx_addr    (nack_rx_addr),
      .m_qlk_valid     (lk_valid[CW_TLB_CLIENT_CMPREQ]),
      .m_qlk_ready     (lk_ready[CW_TLB_CLIENT_CMPREQ]),
      .m_qlk_page      (lk_page[CW_TLB_CLIENT_CMPREQ*CW_PAGE_NUM_W+:CW_PAGE_NUM_W]),
      .m_qlk_ctx       (lk_ctx[CW_TLB_CLIENT_CMPREQ*CW_CTX_W+:CW_CTX_W]),
      .m_qlk_read      (lk_read[CW_TLB_CLIENT_CMPREQ]),
      .m_qlk_write     (lk_write[CW_TLB_CLIENT_CMPREQ]),
      .s_qres_valid    (res_valid[CW_TLB_CLIENT_CMPREQ]),
      .s_qres_ready    (res_ready[CW_TLB_CLIENT_CMPREQ]),
      .s_qres_frame    (res_frame[CW_TLB_CLIENT_CMPREQ*CW_FRAME_W+:CW_FRAME_W]),
      .s_qres_fault    (res_fault[CW_TLB_CLIENT_CMPREQ]),
      .s_qres_epoch    (res_epoch[CW_TLB_CLIENT_CMPREQ]),
      .m_qrel_valid    (rel_valid[CW_TLB_CLIENT_CMPREQ]),
      .m_qrel_epoch    (rel_epoch[CW_TLB_CLIENT_CMPREQ]),
      .m_rlk_valid     (lk_valid[CW_TLB_CLIENT_CMPRSP]),
      .m_rlk_ready     (lk_ready[CW_TLB_CLIENT_CMPRSP]),
      .m_rlk_page      (lk_page[CW_TLB_CLIENT_CMPRSP*CW_PAGE_NUM_W+:CW_PAGE_NUM_W]),
      .m_rlk_ctx       (lk_ctx[CW_TLB_CLIENT_CMPRSP*CW_CTX_W+:CW_CTX_W]),
      .m_rlk_read      (lk_read[CW_TLB_CLIENT_CMPRSP]),
      .m_rlk_write     (lk_write[CW_TLB_CLIENT_CMPRSP]),
      .s_rres_valid    (res_valid[CW_TLB_CLIENT_CMPRSP]),
      .s_rres_ready    (res_ready[CW_TLB_CLIENT_CMPRSP]),
      .s_rres_frame    (res_frame[CW_TLB_CLIENT_CMPRSP*CW_FRAME_W+:CW_FRAME_W]),
      .s_rres_fault    (res_fault[CW_TLB_CLIENT_CMPRSP]),
      .s_rres_epoch    (res_epoch[CW_TLB_CLIENT_CMPRSP]),
      .m_rrel_valid    (rel_valid[CW_TLB_CLIENT_CMPRSP]),
      .m_rrel_epoch    (rel_epoch[CW_TLB_CLIENT_CMPRSP]),
      .m_ntf_valid     (ntf_valid[CW_NTF_SRC_CMP]),
      .m_ntf_ready     (ntf_ready[CW_NTF_SRC_CMP]),
      .m_ntf_ctx       (ntf_ctx[CW_NTF_SRC_CMP*CW_CTX_W+:CW_CTX_W]),
      .m_ntf_irq       (ntf_irq[CW_NTF_SRC_CMP]),
      .m_ntf_entry     (ntf_entry[CW_NTF_SRC_CMP*CW_NE_W+:CW_NE_W]),
      .m_ntf_rec       (ntf_cmp_rec),
      .m_ntf_rec_addr  (ntf_cmp_rec_addr),
      .m_slot_valid    (slot_valid),
      .m_slot_ready    (slot_ready),
      .m_slot_ctx      (slot_ctx),
      .s_ans_valid     (ans_valid),
      .s_ans_code      (ans_code),
      .s_ans_addr      (ans_addr),
      .s_ans_slot      (ans_slot),
      .s_ans_phase     (ans_phase),
      .m_mw_valid      (mw_valid),
      .m_mw_ready      (mw_ready),
      .m_mw_addr       (mw_addr),
      .m_mw_data       (mw_data),
      .m_mw_strb       (mw_strb),
      .s_mw_done       (mw_done),
      .s_mw_err        (mw_err),
      .inb_epoch       (inb_epoch),
      .inb_open        (cmp_inb_open)
  );

  // Gate completer writes behind atomics
  assign wr_aw_valid[CW_WR_CLIENT_CMP_REQ] = lane_awvalid[GATE_REQ] && !cw_awblock[GATE_REQ];
  assign wr_aw_valid[CW_WR_CLIENT_CMP_RSP] = lane_awvalid[GATE_RSP] && !cw_awblock[GATE_RSP];
  assign lane_awready[GATE_REQ] = wr_aw_ready[CW_WR_CLIENT_CMP_REQ] && !cw_awblock[GATE_REQ];
  assign lane_awready[GATE_RSP] = wr_aw_ready[CW_WR_CLIENT_CMP_RSP] && !cw_awblock[GATE_RSP];
  assign cw_awfire[GATE_REQ] = wr_aw_valid[CW_WR_CLIENT_CMP_REQ] &&
      wr_aw_ready[CW_WR_CLIENT_CMP_REQ];
  assign cw_awfire[GATE_RSP] = wr_aw_valid[CW_WR_CLIENT_CMP_RSP] &&
      wr_aw_ready[CW_WR_CLIENT_CMP_RSP];
  assign cw_bvalid[GATE_REQ] = wr_b_valid[CW_WR_CLIENT_CMP_REQ];
  assign cw_bvalid[GATE_RSP] = wr_b_valid[CW_WR_CLIENT_CMP_RSP];

  assign wr_aw_addr[CW_WR_CLIENT_CMP_REQ*CW_ADDR_W+:CW_ADDR_W] =
      lane_awaddr[GATE_REQ*CW_ADDR_W+:CW_ADDR_W];
  assign wr_aw_addr[CW_WR_CLIENT_CMP_RSP*CW_ADDR_W+:CW_ADDR_W] =
      lane_awaddr[GATE_RSP*CW_ADDR_W+:CW_ADDR_W];
  assign wr_aw_len[CW_WR_CLIENT_CMP_REQ*CW_AXI_LEN_W+:CW_AXI_LEN_W] =
      lane_awlen[GATE_REQ*CW_AXI_LEN_W+:CW_AXI_LEN_W];
  assign wr_aw_len[CW_WR_CLIENT_CMP_RSP*CW_AXI_LEN_W+:CW_AXI_LEN_W] =
      lane_awlen[GATE_RSP*CW_AXI_LEN_W+:CW_AXI_LEN_W];

  // Get tracker
  cw_gtrk u_gtrk (
      .clk           (clk),
      .rst_n         (rst_n),
      .timeout       (timeout),
      .alloc_avail   (tag_avail),
      .alloc_tag     (tag_id),
      .alloc_gen     (tag_gen),
      .alloc_take    (tag_take),
      .alloc_ctx     (tag_ctx),
      .alloc_cmd     (tag_cmd),
      .alloc_node    (tag_node),
      .alloc_peer_ctx(tag_peer_ctx),
      .alloc_addr    (tag_addr),
      .alloc_len     (tag_len),
      .alloc_msg     (tag_msg),
      .alloc_irq     (tag_irq),
      .alloc_ntf_en  (tag_ntf_en),
      .alloc_bypass  (tag_bypass),
      .sent_valid    (tag_sent_valid),
      .sent_tag      (tag_sent_tag),
      .clm_valid     (clm_valid),
      .clm_kind      (clm_kind),
      .clm_tag       (clm_tag),
      .clm_gen       (clm_gen),
      .clm_err       (clm_err),
      .clm_value     (clm_value),
      .clm_ofs       (clm_ofs),
      .clm_res_valid (clm_res_valid),
      .clm_res_ok    (clm_res_ok),
      .clm_res_addr  (clm_res_addr),
      .clm_res_ctx   (clm_res_ctx),
      .clm_res_bypass(clm_res_bypass),
      .wdone_valid   (wdone_valid),
      .wdone_tag     (wdone_tag),
      .wdone_gen     (wdone_gen),
      .wdone_bytes   (wdone_bytes),
      .wdone_err     (wdone_err),
      .ntf_valid     (ntf_trk_valid),
      .ntf_ready     (ntf_trk_ready),
      .ntf_ctx       (ntf_trk_ctx),
      .ntf_irq       (ntf_trk_irq),
      .ntf_entry     (ntf_trk_entry),
      .err_valid     (trk_err_valid),
      .err_code      (trk_err_code),
      .err_ctx       (trk_err_ctx),
      .err_node      (trk_err_node),
      .err_cmd       (trk_err_cmd),
      .err_addr      (trk_err_addr),
      .tag_busy      (tag_busy),
      .ctx_teardown  (ctx_teardown),
      .td_ctx        (td_ctx),
      .td_tags_clear (td_tags_clear)
  );

  assign ntf_valid[CW_NTF_SRC_TRK] = ntf_trk_valid;
  assign ntf_ctx[CW_NTF_SRC_TRK*CW_CTX_W+:CW_CTX_W] = ntf_trk_ctx;
  assign ntf_irq[CW_NTF_SRC_TRK] = ntf_trk_irq;
  assign ntf_entry[CW_NTF_SRC_TRK*CW_NE_W+:CW_NE_W] = ntf_trk_entry;
  assign ntf_trk_ready = ntf_ready[CW_NTF_SRC_TRK];

  // Responder
  cw_rsp u_rsp (
      .clk          (clk),
      .rst_n        (rst_n),
      .node_id      (node_id),
      .global_enable(global_enable),
      .ctx_enable   (ctx_enable),
      .ctx_teardown (ctx_teardown),
      .ctx_priv     (ctx_priv),
      .s_req_valid  (in_rspreq_valid),
      .s_req_ready  (in_rspreq_ready),
      .s_req_data   (in_rspreq_data),
      .s_req_head   (in_rspreq_head),
      .s_req_tail   (in_rspreq_tail),
      .s_req_abort  (in_rspreq_abort),
      .m_pkt_valid  (rsp_pkt_valid),
      .m_pkt_ready  (rsp_pkt_ready),
      .m_pkt_data   (rsp_pkt_data),
      .m_pkt_head   (rsp_pkt_head),
      .m_pkt_tail   (rsp_pkt_tail),
      .m_pkt_abort  (rsp_pkt_abort),
      .m_rd_valid   (rd_req_valid[CW_RD_CLIENT_RSP]),
      .m_rd_ready   (rd_req_ready[CW_RD_CLIENT_RSP]),
      .m_rd_addr    (rd_req_addr[CW_RD_CLIENT_RSP*CW_ADDR_W+:CW_ADDR_W]),
      .m_rd_len     (rd_req_len[CW_RD_CLIENT_RSP*CW_AXI_LEN_W+:CW_AXI_LEN_W]),
      .m_rd_tag     (rd_req_tag[CW_RD_CLIENT_RSP*CW_RD_TAG_W+:CW_RD_TAG_W]),
      .s_rd_valid   (rd_ret_valid[CW_RD_CLIENT_RSP]),
      .s_rd_data    (rd_ret_data),
      .s_rd_resp    (rd_ret_resp),
      .s_rd_last    (rd_ret_last),
      .s_rd_tag     (rd_ret_tag),
      .m_wr_awvalid (wr_aw_valid[CW_WR_CLIENT_RSP]),
      .m_wr_awready (wr_aw_ready[CW_WR_CLIENT_RSP]),
      .m_wr_awaddr  (wr_aw_addr[CW_WR_CLIENT_RSP*CW_ADDR_W+:CW_ADDR_W]),
      .m_wr_awlen   (wr_aw_len[CW_WR_CLIENT_RSP*CW_AXI_LEN_W+:CW_AXI_LEN_W]),
      .m_wr_awid    (wr_aw_id[CW_WR_CLIENT_RSP*CW_WR_SUB_ID_W+:CW_WR_SUB_ID_W]),
      .m_wr_wvalid  (wr_w_valid[CW_WR_CLIENT_RSP]),
      .m_wr_wready  (wr_w_ready[CW_WR_CLIENT_RSP]),
      .m_wr_wdata   (wr_w_data[CW_WR_CLIENT_RSP*CW_BEAT_W+:CW_BEAT_W]),
      .m_wr_wstrb   (wr_w_strb[CW_WR_CLIENT_RSP*CW_STRB_W+:CW_STRB_W]),
      .m_wr_wlast   (wr_w_last[CW_WR_CLIENT_RSP]),
      .s_wr_bvalid  (wr_b_valid[CW_WR_CLIENT_RSP]),
      .s_wr_bid     (wr_b_id),
      .s_wr_bresp   (wr_b_resp),
      .cw_awvalid   (lane_awvalid),
      .cw_awaddr    (lane_awaddr),
      .cw_awlen     (lane_awlen),
      .cw_awslot    (wr_aw_id[CW_WR_CLIENT_CMP_RSP*CW_WR_SUB_ID_W+:CW_WR_SUB_ID_W]),
      .cw_awblock   (cw_awblock),
      .cw_awfire    (cw_awfire),
      .cw_bvalid    (cw_bvalid),
      .cw_bid       (wr_b_id),
      .nack_tx      (rsp_nack_tx),
      .m_lk_valid   (lk_valid[CW_TLB_CLIENT_RSP]),
      .m_lk_ready   (lk_ready[CW_TLB_CLIENT_RSP]),
      .m_lk_page    (lk_page[CW_TLB_CLIENT_RSP*CW_PAGE_NUM_W+:CW_PAGE_NUM_W]),
      .m_lk_ctx     (lk_ctx[CW_TLB_CLIENT_RSP*CW_CTX_W+:CW_CTX_W]),
      .m_lk_read    (lk_read[CW_TLB_CLIENT_RSP]),
      .m_lk_write   (lk_write[CW_TLB_CLIENT_RSP]),
      .s_res_valid  (res_valid[CW_TLB_CLIENT_RSP]),
      .s_res_ready  (res_ready[CW_TLB_CLIENT_RSP]),
      .s_res_frame  (res_frame[CW_TLB_CLIENT_RSP*CW_FRAME_W+:CW_FRAME_W]),
      .s_res_fault  (res_fault[CW_TLB_CLIENT_RSP]),
      .s_res_epoch  (res_epoch[CW_TLB_CLIENT_RSP]),
      .m_rel_valid  (rel_valid[CW_TLB_CLIENT_RSP]),
      .m_rel_epoch  (rel_epoch[CW_TLB_CLIENT_RSP]),
      .m_ntf_valid  (ntf_valid[CW_NTF_SRC_RSP]),
      .m_ntf_ready  (ntf_ready[CW_NTF_SRC_RSP]),
      .m_ntf_ctx    (ntf_ctx[CW_NTF_SRC_RSP*CW_CTX_W+:CW_CTX_W]),
      .m_ntf_irq    (ntf_irq[CW_NTF_SRC_RSP]),
      .m_ntf_entry  (ntf_entry[CW_NTF_SRC_RSP*CW_NE_W+:CW_NE_W]),
      .m_mr_valid   (mr_valid),
      .m_mr_ready   (mr_ready),
      .m_mr_addr    (mr_addr),
      .s_mr_valid   (mr_done),
      .s_mr_data    (mr_data),
      .s_mr_err     (mr_err),
      .inb_epoch    (inb_epoch),
      .inb_open     (rsp_inb_open)
  );

  // Tag states are observed only by the checkers.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_tag_busy = ^tag_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // Translation unit
  cw_tlb u_tlb (
      .clk        (clk),
      .rst_n      (rst_n),
      .tt_base    (tt_base),
      .tt_size    (tt_size),
      .s_lk_valid (lk_valid),
      .s_lk_ready (lk_ready),
      .s_lk_page  (lk_page),
      .s_lk_ctx   (lk_ctx),
      .s_lk_read  (lk_read),
      .s_lk_write (lk_write),
      .m_res_valid(res_valid),
      .m_res_ready(res_ready),
      .m_res_frame(res_frame),
      .m_res_fault(res_fault),
      .m_res_epoch(res_epoch),
      .s_rel_valid(rel_valid),
      .s_rel_epoch(rel_epoch),
      .m_rd_valid (rd_req_valid[CW_RD_CLIENT_TLB]),
      .m_rd_ready (rd_req_ready[CW_RD_CLIENT_TLB]),
      .m_rd_addr  (rd_req_addr[CW_RD_CLIENT_TLB*CW_ADDR_W+:CW_ADDR_W]),
      .m_rd_len   (rd_req_len[CW_RD_CLIENT_TLB*CW_AXI_LEN_W+:CW_AXI_LEN_W]),
      .m_rd_tag   (rd_req_tag[CW_RD_CLIENT_TLB*CW_RD_TAG_W+:CW_RD_TAG_W]),
      .s_rd_valid (rd_ret_valid[CW_RD_CLIENT_TLB]),
      .s_rd_data  (rd_ret_data),
      .s_rd_resp  (rd_ret_resp),
      .s_rd_last  (rd_ret_last),
      .s_rd_tag   (rd_ret_tag),
      .s_inv_valid(inv_valid),
      .s_inv_kind (inv_kind),
      .s_inv_ctx  (inv_ctx),
      .s_inv_page (inv_page),
      .inv_busy   (inv_busy),
      .inv_done   (inv_done)
  );

  // Receive unit
  cw_rcv u_rcv (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_slot_valid (slot_valid),
      .s_slot_ready (slot_ready),
      .s_slot_ctx   (slot_ctx),
      .m_ans_valid  (ans_valid),
      .m_ans_code   (ans_code),
      .m_ans_addr   (ans_addr),
      .m_ans_slot   (ans_slot),
      .m_ans_phase  (ans_phase),
      .s_recb_valid (recb_valid),
      .s_recb_ctx   (recb_ctx),
      .s_rcvop_valid(rcvop_valid),
      .s_rcvop_ready(rcvop_ready),
      .s_rcvop_write(rcvop_write),
      .s_rcvop_ctx  (rcvop_ctx),
      .s_rcvop_index(rcvop_index),
      .s_rcvop_wdata(rcvop_wdata),
      .s_rcvop_wstrb(rcvop_wstrb),
      .m_rcvop_valid(rcvop_done),
      .m_rcvop_rdata(rcvop_rdata),
      .td_start     (td_start),
      .td_ctx       (td_ctx),
      .recv_full    (recv_full)
  );

  // Notification engine
  cw_ntf u_ntf (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_ntf_valid    (ntf_valid),
      .s_ntf_ready    (ntf_ready),
      .s_ntf_ctx      (ntf_ctx),
      .s_ntf_irq      (ntf_irq),
      .s_ntf_entry    (ntf_entry),
      .s_cmp_rec      (ntf_cmp_rec),
      .s_cmp_rec_addr (ntf_cmp_rec_addr),
      .m_recb_valid   (recb_valid),
      .m_recb_ctx     (recb_ctx),
      .s_rop_valid    (rop_valid),
      .s_rop_ready    (rop_ready),
      .s_rop_write    (rop_write),
      .s_rop_ctx      (rop_ctx),
      .s_rop_index    (rop_index),
      .s_rop_wdata    (rop_wdata),
      .s_rop_wstrb    (rop_wstrb),
      .m_rop_valid    (rop_done),
      .m_rop_rdata    (rop_rdata),
      .msi_addr       (msi_addr),
      .overflow       (ntf_overflow),
      .write_err_valid(ntf_err_valid),
      .write_err_ctx  (ntf_err_ctx),
      .write_err_cmd  (ntf_err_cmd),
      .write_err_addr (ntf_err_addr),
      .td_ctx         (td_ctx),
      .td_idle        (td_ntf_idle),
      .m_wr_awvalid   (wr_aw_valid[CW_WR_CLIENT_NTF]),
      .m_wr_awready   (wr_aw_ready[CW_WR_CLIENT_NTF]),
      .m_wr_awaddr    (wr_aw_addr[CW_WR_CLIENT_NTF*CW_ADDR_W+:CW_ADDR_W]),
      .m_wr_awlen     (wr_aw_len[CW_WR_CLIENT_NTF*CW_AXI_LEN_W+:CW_AXI_LEN_W]),
      .m_wr_awid      (wr_aw_id[CW_WR_CLIENT_NTF*CW_WR_SUB_ID_W+:CW_WR_SUB_ID_W]),
      .m_wr_wvalid    (wr_w_valid[CW_WR_CLIENT_NTF]),
      .m_wr_wready    (wr_w_ready[CW_WR_CLIENT_NTF]),
      .m_wr_wdata     (wr_w_data[CW_WR_CLIENT_NTF*CW_BEAT_W+:CW_BEAT_W]),
      .m_wr_wstrb     (wr_w_strb[CW_WR_CLIENT_NTF*CW_STRB_W+:CW_STRB_W]),
      .m_wr_wlast     (wr_w_last[CW_WR_CLIENT_NTF]),
      .s_wr_bvalid    (wr_b_valid[CW_WR_CLIENT_NTF]),
      .s_wr_bid       (wr_b_id),
      .s_wr_bresp     (wr_b_resp)
  );

  // Host AXI master
  cw_axm u_axm (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .s_rd_valid   (rd_req_valid),
      .s_rd_ready   (rd_req_ready),
      .s_rd_addr    (rd_req_addr),
      .s_rd_len     (rd_req_len),
      .s_rd_tag     (rd_req_tag),
      .m_rd_valid   (rd_ret_valid),
      .m_rd_data    (rd_ret_data),
      .m_rd_resp    (rd_ret_resp),
      .m_rd_last    (rd_ret_last),
      .m_rd_tag     (rd_ret_tag),
      .s_wr_awvalid (wr_aw_valid),
      .s_wr_awready (wr_aw_ready),
      .s_wr_awaddr  (wr_aw_addr),
      .s_wr_awlen   (wr_aw_len),
      .s_wr_awid    (wr_aw_id),
      .s_wr_wvalid  (wr_w_valid),
      .s_wr_wready  (wr_w_ready),
      .s_wr_wdata   (wr_w_data),
      .s_wr_wstrb   (wr_w_strb),
      .s_wr_wlast   (wr_w_last),
      .m_wr_bvalid  (wr_b_valid),
      .m_wr_bid     (wr_b_id),
      .m_wr_bresp   (wr_b_resp)
  );

endmodule
