// Conwy-RMA engine top level

module cw_rma #(
    parameter integer DB_ID_W = 8,
    parameter integer PARTNER_REQ_FLITS = 64,
    parameter integer PARTNER_RSP_FLITS = 16
) (
    input wire clk,
    input wire rst_n,

    // Doorbell AXI4 slave
    input  wire [DB_ID_W-1:0] s_db_awid,
    input  wire [       47:0] s_db_awaddr,
    input  wire [        7:0] s_db_awlen,
    input  wire [        2:0] s_db_awsize,
    input  wire [        1:0] s_db_awburst,
    input  wire               s_db_awvalid,
    output wire               s_db_awready,
    input  wire [      255:0] s_db_wdata,
    input  wire [       31:0] s_db_wstrb,
    input  wire               s_db_wlast,
    input  wire               s_db_wvalid,
    output wire               s_db_wready,
    output wire [DB_ID_W-1:0] s_db_bid,
    output wire [        1:0] s_db_bresp,
    output wire               s_db_bvalid,
    input  wire               s_db_bready,
    input  wire [DB_ID_W-1:0] s_db_arid,
    input  wire [       47:0] s_db_araddr,
    input  wire [        7:0] s_db_arlen,
    input  wire [        2:0] s_db_arsize,
    input  wire [        1:0] s_db_arburst,
    input  wire               s_db_arvalid,
    output wire               s_db_arready,
    output wire [DB_ID_W-1:0] s_db_rid,
    output wire [      255:0] s_db_rdata,
    output wire [        1:0] s_db_rresp,
    output wire               s_db_rlast,
    output wire               s_db_rvalid,
    input  wire               s_db_rready,

    // Register AXI4-Lite slave
    input  wire [15:0] s_reg_awaddr,
    input  wire        s_reg_awvalid,
    output wire        s_reg_awready,
    input  wire [31:0] s_reg_wdata,
    input  wire [ 3:0] s_reg_wstrb,
    input  wire        s_reg_wvalid,
    output wire        s_reg_wready,
    output wire [ 1:0] s_reg_bresp,
    output wire        s_reg_bvalid,
    input  wire        s_reg_bready,
    input  wire [15:0] s_reg_araddr,
    input  wire        s_reg_arvalid,
    output wire        s_reg_arready,
    output wire [31:0] s_reg_rdata,
    output wire [ 1:0] s_reg_rresp,
    output wire        s_reg_rvalid,
    input  wire        s_reg_rready,

    // Host AXI4 master
    output wire [  6:0] m_axi_awid,
    output wire [ 47:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [255:0] m_axi_wdata,
    output wire [ 31:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire [  6:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    output wire [  6:0] m_axi_arid,
    output wire [ 47:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire [  6:0] m_axi_rid,
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,

    // Network egress
    output wire         m_net_valid,
    output wire [255:0] m_net_data,
    output wire         m_net_vc,
    output wire         m_net_head,
    output wire         m_net_tail,
    output wire         m_net_abort,
    input  wire         s_net_credit_valid,
    input  wire         s_net_credit_vc,

    // Network ingress
    input  wire         s_net_valid,
    input  wire [255:0] s_net_data,
    input  wire         s_net_vc,
    input  wire         s_net_head,
    input  wire         s_net_tail,
    input  wire         s_net_abort,
    output wire         m_net_credit_valid,
    output wire         m_net_credit_vc
);

  `include "cw_rma_defs.vh"

  // Commands supported in this release: put and immediate put
  localparam [7:0] SUPPORTED_CMDS = 8'b0000_0101;
  localparam XLAT_PRESENT = 1'b0;

  localparam integer RDN = CW_RD_CLIENTS;
  localparam integer WRN = CW_WR_CLIENTS;

  // Context state and configuration
  wire [          CW_NODE_W-1:0] node_id;
  wire                           global_enable;
  wire [         CW_NUM_CTX-1:0] ctx_enable;
  wire [         CW_NUM_CTX-1:0] ctx_priv;
  wire [         CW_NUM_CTX-1:0] ctx_teardown;
  wire [CW_NUM_CTX*CW_INC_W-1:0] ctx_incarnation;

  // Doorbell to command queue
  wire                           cmdq_space;
  wire                           cmdq_reserve;
  wire                           cmdq_release;
  wire                           db_cmd_valid;
  wire [            CW_CQ_W-1:0] db_cmd_data;
  wire                           db_reject;

  // Command queue to requester
  wire                           cq_cmd_valid;
  wire                           cq_cmd_ready;
  wire [            CW_CQ_W-1:0] cq_cmd_data;

  // AXI master read clients
  wire [                RDN-1:0] rd_req_valid;
  wire [                RDN-1:0] rd_req_ready;
  wire [      RDN*CW_ADDR_W-1:0] rd_req_addr;
  wire [   RDN*CW_AXI_LEN_W-1:0] rd_req_len;
  wire [    RDN*CW_RD_TAG_W-1:0] rd_req_tag;
  wire [                RDN-1:0] rd_ret_valid;
  wire [          CW_BEAT_W-1:0] rd_ret_data;
  wire [                    1:0] rd_ret_resp;
  wire                           rd_ret_last;
  wire [        CW_RD_TAG_W-1:0] rd_ret_tag;

  // AXI master write clients
  wire [                WRN-1:0] wr_aw_valid;
  wire [                WRN-1:0] wr_aw_ready;
  wire [      WRN*CW_ADDR_W-1:0] wr_aw_addr;
  wire [   WRN*CW_AXI_LEN_W-1:0] wr_aw_len;
  wire [ WRN*CW_WR_SUB_ID_W-1:0] wr_aw_id;
  wire [                WRN-1:0] wr_w_valid;
  wire [                WRN-1:0] wr_w_ready;
  wire [      WRN*CW_BEAT_W-1:0] wr_w_data;
  wire [      WRN*CW_STRB_W-1:0] wr_w_strb;
  wire [                WRN-1:0] wr_w_last;
  wire [                WRN-1:0] wr_b_valid;
  wire [     CW_WR_SUB_ID_W-1:0] wr_b_id;
  wire [                    1:0] wr_b_resp;

  // Requester packets
  wire                           req_pkt_valid;
  wire                           req_pkt_ready;
  wire [          CW_BEAT_W-1:0] req_pkt_data;
  wire                           req_pkt_head;
  wire                           req_pkt_tail;
  wire                           req_pkt_abort;

  // Completer packets
  wire                           cmp_pkt_valid;
  wire                           cmp_pkt_ready;
  wire [          CW_BEAT_W-1:0] cmp_pkt_data;
  wire                           cmp_pkt_head;
  wire                           cmp_pkt_tail;
  wire                           cmp_pkt_abort;

  // Request VC ingress, monitor and consumers
  wire                           mon_req_valid;
  wire [          CW_BEAT_W-1:0] mon_req_data;
  wire                           mon_req_head;
  wire                           mon_req_tail;
  wire                           mon_req_abort;
  wire                           in_cmpreq_valid;
  wire                           in_cmpreq_ready;
  wire [          CW_BEAT_W-1:0] in_cmpreq_data;
  wire                           in_cmpreq_head;
  wire                           in_cmpreq_tail;
  wire                           in_cmpreq_abort;
  // Get and atomic requests are drained until the responder is built,
  // because no conforming peer sends them in this release.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                           in_rspreq_valid;
  wire [          CW_BEAT_W-1:0] in_rspreq_data;
  wire                           in_rspreq_head;
  wire                           in_rspreq_tail;
  wire                           in_rspreq_abort;
  wire                           rsp_pkt_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Response VC ingress
  wire                           in_cmprsp_valid;
  wire                           in_cmprsp_ready;
  wire [          CW_BEAT_W-1:0] in_cmprsp_data;
  wire                           in_cmprsp_head;
  wire                           in_cmprsp_tail;
  wire                           in_cmprsp_abort;

  // Error and event reports
  wire                           req_err_valid;
  wire [           CW_ERR_W-1:0] req_err_code;
  wire [           CW_CTX_W-1:0] req_err_ctx;
  wire [          CW_NODE_W-1:0] req_err_node;
  wire [           CW_CMD_W-1:0] req_err_cmd;
  wire [          CW_ADDR_W-1:0] req_err_addr;
  wire                           nack_rx_valid;
  wire [           CW_ERR_W-1:0] nack_rx_code;
  wire [           CW_CTX_W-1:0] nack_rx_ctx;
  wire [          CW_NODE_W-1:0] nack_rx_node;
  wire [           CW_CMD_W-1:0] nack_rx_cmd;
  wire [          CW_ADDR_W-1:0] nack_rx_addr;
  wire                           nack_tx;
  wire                           ack_rx;
  wire                           stale_drop;
  wire                           abort_rx;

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
      .db_reject      (db_reject),
      .req_err_valid  (req_err_valid),
      .req_err_code   (req_err_code),
      .req_err_ctx    (req_err_ctx),
      .req_err_node   (req_err_node),
      .req_err_cmd    (req_err_cmd),
      .req_err_addr   (req_err_addr),
      .nack_rx_valid  (nack_rx_valid),
      .nack_rx_code   (nack_rx_code),
      .nack_rx_ctx    (nack_rx_ctx),
      .nack_rx_node   (nack_rx_node),
      .nack_rx_cmd    (nack_rx_cmd),
      .nack_rx_addr   (nack_rx_addr),
      .nack_tx        (nack_tx),
      .ack_rx         (ack_rx),
      .stale_drop     (stale_drop),
      .abort_rx       (abort_rx)
  );

  // Doorbell decoder
  cw_db #(
      .DB_ID_W       (DB_ID_W),
      .SUPPORTED_CMDS(SUPPORTED_CMDS),
      .XLAT_PRESENT  (XLAT_PRESENT)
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
      .cmdq_reserve (cmdq_reserve),
      .cmdq_release (cmdq_release),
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
      .s_rsp_valid       (1'b0),
      .s_rsp_ready       (rsp_pkt_ready),
      .s_rsp_data        ({CW_BEAT_W{1'b0}}),
      .s_rsp_head        (1'b0),
      .s_rsp_tail        (1'b0),
      .s_rsp_abort       (1'b0),
      .mon_req_valid     (mon_req_valid),
      .mon_req_data      (mon_req_data),
      .mon_req_head      (mon_req_head),
      .mon_req_tail      (mon_req_tail),
      .mon_req_abort     (mon_req_abort),
      .m_cmpreq_valid    (in_cmpreq_valid),
      .m_cmpreq_ready    (in_cmpreq_ready),
      .m_cmpreq_data     (in_cmpreq_data),
      .m_cmpreq_head     (in_cmpreq_head),
      .m_cmpreq_tail     (in_cmpreq_tail),
      .m_cmpreq_abort    (in_cmpreq_abort),
      .m_rspreq_valid    (in_rspreq_valid),
      .m_rspreq_ready    (1'b1),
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
      .clk            (clk),
      .rst_n          (rst_n),
      .node_id        (node_id),
      .global_enable  (global_enable),
      .ctx_enable     (ctx_enable),
      .ctx_priv       (ctx_priv),
      .ctx_incarnation(ctx_incarnation),
      .mon_req_valid  (mon_req_valid),
      .mon_req_data   (mon_req_data),
      .mon_req_head   (mon_req_head),
      .mon_req_tail   (mon_req_tail),
      .mon_req_abort  (mon_req_abort),
      .s_req_valid    (in_cmpreq_valid),
      .s_req_ready    (in_cmpreq_ready),
      .s_req_data     (in_cmpreq_data),
      .s_req_head     (in_cmpreq_head),
      .s_req_tail     (in_cmpreq_tail),
      .s_req_abort    (in_cmpreq_abort),
      .s_rsp_valid    (in_cmprsp_valid),
      .s_rsp_ready    (in_cmprsp_ready),
      .s_rsp_data     (in_cmprsp_data),
      .s_rsp_head     (in_cmprsp_head),
      .s_rsp_tail     (in_cmprsp_tail),
      .s_rsp_abort    (in_cmprsp_abort),
      .m_wr_awvalid   (wr_aw_valid[CW_WR_CLIENT_CMP_REQ]),
      .m_wr_awready   (wr_aw_ready[CW_WR_CLIENT_CMP_REQ]),
      .m_wr_awaddr    (wr_aw_addr[CW_WR_CLIENT_CMP_REQ*CW_ADDR_W+:CW_ADDR_W]),
      .m_wr_awlen     (wr_aw_len[CW_WR_CLIENT_CMP_REQ*CW_AXI_LEN_W+:CW_AXI_LEN_W]),
      .m_wr_awid      (wr_aw_id[CW_WR_CLIENT_CMP_REQ*CW_WR_SUB_ID_W+:CW_WR_SUB_ID_W]),
      .m_wr_wvalid    (wr_w_valid[CW_WR_CLIENT_CMP_REQ]),
      .m_wr_wready    (wr_w_ready[CW_WR_CLIENT_CMP_REQ]),
      .m_wr_wdata     (wr_w_data[CW_WR_CLIENT_CMP_REQ*CW_BEAT_W+:CW_BEAT_W]),
      .m_wr_wstrb     (wr_w_strb[CW_WR_CLIENT_CMP_REQ*CW_STRB_W+:CW_STRB_W]),
      .m_wr_wlast     (wr_w_last[CW_WR_CLIENT_CMP_REQ]),
      .s_wr_bvalid    (wr_b_valid[CW_WR_CLIENT_CMP_REQ]),
      .s_wr_bid       (wr_b_id),
      .s_wr_bresp     (wr_b_resp),
      .m_pkt_valid    (cmp_pkt_valid),
      .m_pkt_ready    (cmp_pkt_ready),
      .m_pkt_data     (cmp_pkt_data),
      .m_pkt_head     (cmp_pkt_head),
      .m_pkt_tail     (cmp_pkt_tail),
      .m_pkt_abort    (cmp_pkt_abort),
      .nack_tx        (nack_tx),
      .ack_rx         (ack_rx),
      .stale_drop     (stale_drop),
      .nack_rx_valid  (nack_rx_valid),
      .nack_rx_code   (nack_rx_code),
      .nack_rx_ctx    (nack_rx_ctx),
      .nack_rx_node   (nack_rx_node),
      .nack_rx_cmd    (nack_rx_cmd),
      .nack_rx_addr   (nack_rx_addr)
  );

  // Read clients not present in this release
  assign rd_req_valid[CW_RD_CLIENTS-1:1] = {(CW_RD_CLIENTS - 1) {1'b0}};
  assign rd_req_addr[RDN*CW_ADDR_W-1:CW_ADDR_W] = {((RDN - 1) * CW_ADDR_W) {1'b0}};
  assign rd_req_len[RDN*CW_AXI_LEN_W-1:CW_AXI_LEN_W] = {((RDN - 1) * CW_AXI_LEN_W) {1'b0}};
  assign rd_req_tag[RDN*CW_RD_TAG_W-1:CW_RD_TAG_W] = {((RDN - 1) * CW_RD_TAG_W) {1'b0}};

  // Write clients not present in this release
  assign wr_aw_valid[WRN-1:1] = {(WRN - 1) {1'b0}};
  assign wr_aw_addr[WRN*CW_ADDR_W-1:CW_ADDR_W] = {((WRN - 1) * CW_ADDR_W) {1'b0}};
  assign wr_aw_len[WRN*CW_AXI_LEN_W-1:CW_AXI_LEN_W] = {((WRN - 1) * CW_AXI_LEN_W) {1'b0}};
  assign wr_aw_id[WRN*CW_WR_SUB_ID_W-1:CW_WR_SUB_ID_W] = {((WRN - 1) * CW_WR_SUB_ID_W) {1'b0}};
  assign wr_w_valid[WRN-1:1] = {(WRN - 1) {1'b0}};
  assign wr_w_data[WRN*CW_BEAT_W-1:CW_BEAT_W] = {((WRN - 1) * CW_BEAT_W) {1'b0}};
  assign wr_w_strb[WRN*CW_STRB_W-1:CW_STRB_W] = {((WRN - 1) * CW_STRB_W) {1'b0}};
  assign wr_w_last[WRN-1:1] = {(WRN - 1) {1'b0}};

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
