// Responder

module cw_rsp (
    clk,
    rst_n,
    node_id,
    global_enable,
    ctx_enable,
    ctx_teardown,
    s_req_valid,
    s_req_ready,
    s_req_data,
    s_req_head,
    s_req_tail,
    s_req_abort,
    m_pkt_valid,
    m_pkt_ready,
    m_pkt_data,
    m_pkt_head,
    m_pkt_tail,
    m_pkt_abort,
    m_rd_valid,
    m_rd_ready,
    m_rd_addr,
    m_rd_len,
    m_rd_tag,
    s_rd_valid,
    s_rd_data,
    s_rd_resp,
    s_rd_last,
    s_rd_tag,
    m_wr_awvalid,
    m_wr_awready,
    m_wr_awaddr,
    m_wr_awlen,
    m_wr_awid,
    m_wr_wvalid,
    m_wr_wready,
    m_wr_wdata,
    m_wr_wstrb,
    m_wr_wlast,
    s_wr_bvalid,
    s_wr_bid,
    s_wr_bresp,
    cw_awvalid,
    cw_awaddr,
    cw_awlen,
    cw_awslot,
    cw_awblock,
    cw_awfire,
    cw_bvalid,
    cw_bid,
    nack_tx,
    m_lk_valid,
    m_lk_ready,
    m_lk_page,
    m_lk_ctx,
    m_lk_read,
    m_lk_write,
    s_res_valid,
    s_res_ready,
    s_res_frame,
    s_res_fault,
    s_res_epoch,
    m_rel_valid,
    m_rel_epoch,
    m_ntf_valid,
    m_ntf_ready,
    m_ntf_ctx,
    m_ntf_irq,
    m_ntf_entry,
    m_mr_valid,
    m_mr_ready,
    m_mr_addr,
    s_mr_valid,
    s_mr_data,
    s_mr_err,
    ctx_priv,
    inb_epoch,
    inb_open
);

  `include "cw_rma_defs.vh"

  localparam integer SOURCES = 3;
  localparam integer SOURCE_NACK = 0;
  localparam integer SOURCE_GET = 1;
  localparam integer SOURCE_AMO = 2;
  localparam integer READERS = 2;
  localparam integer READER_GET = 0;
  localparam integer READER_AMO = 1;
  localparam integer QUEUE_DEPTH = 2;
  localparam integer PKT_W = CW_BEAT_W + 2;
  localparam integer READ_REQUEST_W = CW_ADDR_W + CW_AXI_LEN_W + CW_RD_TAG_W;
  localparam [CW_RD_TAG_W-1:0] RD_TAG_AMO = 1 << CW_RSP_RD_AMO_BIT;
  localparam integer RECORD_W = 1 + 1 + CW_CTX_W + 1 + CW_NE_W;
  localparam integer OPEN_W = 7;
  localparam integer PENDING_W = 7;
  // The atomic engine releases at most two translations per epoch and cycle.
  localparam integer RELEASE_COUNT_W = 2;
  localparam integer RELEASE_ADD_W = RELEASE_COUNT_W + 1;

  input wire clk;
  input wire rst_n;
  input wire [CW_NODE_W-1:0] node_id;
  input wire global_enable;
  input wire [CW_NUM_CTX-1:0] ctx_enable;
  input wire [CW_NUM_CTX-1:0] ctx_teardown;

  // Request VC input
  input wire s_req_valid;
  output wire s_req_ready;
  input wire [CW_BEAT_W-1:0] s_req_data;
  input wire s_req_head;
  input wire s_req_tail;
  input wire s_req_abort;

  // Response-VC packets
  output wire m_pkt_valid;
  input wire m_pkt_ready;
  output wire [CW_BEAT_W-1:0] m_pkt_data;
  output wire m_pkt_head;
  output wire m_pkt_tail;
  output wire m_pkt_abort;

  // Read client
  output wire m_rd_valid;
  input wire m_rd_ready;
  output wire [CW_ADDR_W-1:0] m_rd_addr;
  output wire [CW_AXI_LEN_W-1:0] m_rd_len;
  output wire [CW_RD_TAG_W-1:0] m_rd_tag;
  input wire s_rd_valid;
  input wire [CW_BEAT_W-1:0] s_rd_data;
  input wire [CW_AXI_RESP_W-1:0] s_rd_resp;
  input wire s_rd_last;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the owner bit and the slot or entry bits are set.
  input wire [CW_RD_TAG_W-1:0] s_rd_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Write client for atomics
  output wire m_wr_awvalid;
  input wire m_wr_awready;
  output wire [CW_ADDR_W-1:0] m_wr_awaddr;
  output wire [CW_AXI_LEN_W-1:0] m_wr_awlen;
  output wire [CW_WR_SUB_ID_W-1:0] m_wr_awid;
  output wire m_wr_wvalid;
  input wire m_wr_wready;
  output wire [CW_BEAT_W-1:0] m_wr_wdata;
  output wire [CW_STRB_W-1:0] m_wr_wstrb;
  output wire m_wr_wlast;
  input wire s_wr_bvalid;
  input wire [CW_WR_SUB_ID_W-1:0] s_wr_bid;
  input wire [CW_AXI_RESP_W-1:0] s_wr_bresp;

  // Completer write gate
  input wire [CW_RSP_CMP_CLIENTS-1:0] cw_awvalid;
  input wire [CW_RSP_CMP_CLIENTS*CW_ADDR_W-1:0] cw_awaddr;
  input wire [CW_RSP_CMP_CLIENTS*CW_AXI_LEN_W-1:0] cw_awlen;
  input wire [CW_WR_SUB_ID_W-1:0] cw_awslot;
  output wire [CW_RSP_CMP_CLIENTS-1:0] cw_awblock;
  input wire [CW_RSP_CMP_CLIENTS-1:0] cw_awfire;
  input wire [CW_RSP_CMP_CLIENTS-1:0] cw_bvalid;
  input wire [CW_WR_SUB_ID_W-1:0] cw_bid;

  output wire nack_tx;

  // Translation client
  output wire m_lk_valid;
  input wire m_lk_ready;
  output wire [CW_PAGE_NUM_W-1:0] m_lk_page;
  output wire [CW_CTX_W-1:0] m_lk_ctx;
  output wire m_lk_read;
  output wire m_lk_write;
  input wire s_res_valid;
  output wire s_res_ready;
  input wire [CW_FRAME_W-1:0] s_res_frame;
  input wire s_res_fault;
  input wire s_res_epoch;
  output wire m_rel_valid;
  output wire m_rel_epoch;

  // Notification requests
  output wire m_ntf_valid;
  input wire m_ntf_ready;
  output wire [CW_CTX_W-1:0] m_ntf_ctx;
  output wire m_ntf_irq;
  output wire [CW_NE_W-1:0] m_ntf_entry;

  // Management reads
  output wire m_mr_valid;
  input wire m_mr_ready;
  output wire [CW_REG_ADDR_W-1:0] m_mr_addr;
  input wire s_mr_valid;
  input wire [CW_REG_DATA_W-1:0] s_mr_data;
  input wire s_mr_err;
  input wire [CW_NUM_CTX-1:0] ctx_priv;

  // Teardown accounting
  input wire inb_epoch;
  output wire [CW_INB_EPOCHS-1:0] inb_open;

  // Check, translate and queue requests
  wire                  req_accept;
  wire                  req_valid;
  wire                  req_go;
  wire                  req_amo;
  wire                  req_mgmt;
  wire                  req_xlat;
  wire                  req_xepoch;
  wire                  req_inb;
  wire [  CW_ERR_W-1:0] req_err;
  wire [ CW_BEAT_W-1:0] req_hdr;
  wire [ CW_BEAT_W-1:0] req_data;
  wire [CW_FRAME_W-1:0] req_frame;
  wire                  fail_release;
  wire                  fail_release_epoch;

  cw_rsp_in u_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .global_enable(global_enable),
      .ctx_enable   (ctx_enable),
      .ctx_teardown (ctx_teardown),
      .ctx_priv     (ctx_priv),
      .inb_epoch    (inb_epoch),
      .s_req_valid  (s_req_valid),
      .s_req_ready  (s_req_ready),
      .s_req_data   (s_req_data),
      .s_req_head   (s_req_head),
      .s_req_tail   (s_req_tail),
      .s_req_abort  (s_req_abort),
      .m_lk_valid   (m_lk_valid),
      .m_lk_ready   (m_lk_ready),
      .m_lk_page    (m_lk_page),
      .m_lk_ctx     (m_lk_ctx),
      .m_lk_read    (m_lk_read),
      .m_lk_write   (m_lk_write),
      .s_res_valid  (s_res_valid),
      .s_res_ready  (s_res_ready),
      .s_res_frame  (s_res_frame),
      .s_res_fault  (s_res_fault),
      .s_res_epoch  (s_res_epoch),
      .accept       (req_accept),
      .m_req_valid  (req_valid),
      .m_req_ready  (req_go),
      .m_req_amo    (req_amo),
      .m_req_mgmt   (req_mgmt),
      .m_req_xlat   (req_xlat),
      .m_req_xepoch (req_xepoch),
      .m_req_inb    (req_inb),
      .m_req_err    (req_err),
      .m_req_hdr    (req_hdr),
      .m_req_data   (req_data),
      .m_req_frame  (req_frame),
      .rel_valid    (fail_release),
      .rel_epoch    (fail_release_epoch)
  );

  // Dispatch requests
  wire nack_push_ready;
  wire amo_push_ready;
  wire get_ready;
  wire req_failed = (req_err != CW_ERR_NONE);
  wire to_nack = req_valid && req_failed;
  wire to_amo = req_valid && !req_failed && req_amo;
  wire to_get = req_valid && !req_failed && !req_amo;

  assign req_go = (to_nack && nack_push_ready) || (to_amo && amo_push_ready) ||
      (to_get && get_ready);

  // Build the NACK header
  reg [CW_BEAT_W-1:0] nack_hdr;

  always @(*) begin
    nack_hdr = {CW_BEAT_W{1'b0}};
    nack_hdr[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] = CW_PKT_NACK;
    nack_hdr[CW_HDR_DST_NODE_LSB+:CW_NODE_W] = req_hdr[CW_HDR_SRC_NODE_LSB+:CW_NODE_W];
    nack_hdr[CW_HDR_SRC_NODE_LSB+:CW_NODE_W] = node_id;
    nack_hdr[CW_HDR_DST_CTX_LSB+:CW_CTX_W] = req_hdr[CW_HDR_SRC_CTX_LSB+:CW_CTX_W];
    nack_hdr[CW_HDR_SRC_CTX_LSB+:CW_CTX_W] = req_hdr[CW_HDR_DST_CTX_LSB+:CW_CTX_W];
    nack_hdr[CW_HDR_INC_LSB+:CW_INC_W] = req_hdr[CW_HDR_INC_LSB+:CW_INC_W];
    nack_hdr[CW_HDR_IRQ_BIT] = req_hdr[CW_HDR_IRQ_BIT];
    nack_hdr[CW_HDR_NTF_EN_LSB+:CW_NTF_EN_W] = req_hdr[CW_HDR_NTF_EN_LSB+:CW_NTF_EN_W];
    nack_hdr[CW_HDR_CMD_LSB+:CW_CMD_W] = req_hdr[CW_HDR_CMD_LSB+:CW_CMD_W];
    nack_hdr[CW_HDR_LEN_LSB+:CW_LEN_W] = req_hdr[CW_HDR_LEN_LSB+:CW_LEN_W];
    nack_hdr[CW_HDR_DST_ADDR_LSB+:CW_ADDR_W] = req_hdr[CW_HDR_DST_ADDR_LSB+:CW_ADDR_W];
    nack_hdr[CW_HDR_SRC_ADDR_LSB+:CW_ADDR_W] = req_hdr[CW_HDR_SRC_ADDR_LSB+:CW_ADDR_W];
    nack_hdr[CW_HDR_TAG_LSB+:CW_TAG_W] = req_hdr[CW_HDR_TAG_LSB+:CW_TAG_W];
    nack_hdr[CW_HDR_GEN_LSB+:CW_GEN_W] = req_hdr[CW_HDR_GEN_LSB+:CW_GEN_W];
    nack_hdr[CW_HDR_ERR_LSB+:CW_ERR_W] = req_err;
  end

  // Send NACKs as one flit
  wire                             nack_valid;
  wire [            CW_BEAT_W-1:0] nack_head_beat;
  wire                             nack_pop;
  wire [$clog2(QUEUE_DEPTH+1)-1:0] nack_count_unused;
  reg                              nack_second_reg;
  wire [              SOURCES-1:0] source_ready;

  wire                             nack_inb;

  cw_fifo #(
      .WIDTH(CW_BEAT_W + 1),
      .DEPTH(QUEUE_DEPTH)
  ) u_nack_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(to_nack),
      .s_ready(nack_push_ready),
      .s_data ({req_inb, nack_hdr}),
      .m_valid(nack_valid),
      .m_ready(nack_pop),
      .m_data ({nack_inb, nack_head_beat}),
      .count  (nack_count_unused)
  );

  assign nack_pop = nack_valid && source_ready[SOURCE_NACK] && nack_second_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      nack_second_reg <= 1'b0;
    end else if (nack_valid && source_ready[SOURCE_NACK]) begin
      nack_second_reg <= !nack_second_reg;
    end
  end

  // Queue atomics
  wire amo_valid;
  wire amo_ready;
  wire [CW_FLIT_W-1:0] amo_request;
  wire [CW_ADDR_W-1:0] amo_paddr;
  wire amo_xlat;
  wire amo_xepoch;
  wire amo_inb;
  wire [$clog2(QUEUE_DEPTH+1)-1:0] amo_count_unused;
  wire [CW_ADDR_W-1:0] req_amo_paddr = {req_frame, req_hdr[CW_HDR_DST_ADDR_LSB+:CW_PAGE_W]};

  cw_fifo #(
      .WIDTH(CW_FLIT_W + CW_ADDR_W + 3),
      .DEPTH(QUEUE_DEPTH)
  ) u_amo_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(to_amo),
      .s_ready(amo_push_ready),
      .s_data({req_inb, req_xepoch, req_xlat, req_amo_paddr, req_data, req_hdr}),
      .m_valid(amo_valid),
      .m_ready(amo_ready),
      .m_data({amo_inb, amo_xepoch, amo_xlat, amo_paddr, amo_request}),
      .count(amo_count_unused)
  );

  // Get streamer
  wire                      get_rd_valid;
  wire                      get_rd_ready;
  wire [     CW_ADDR_W-1:0] get_rd_addr;
  wire [  CW_AXI_LEN_W-1:0] get_rd_len;
  wire [CW_LAND_SLOT_W-1:0] get_rd_slot;
  wire                      get_pkt_valid;
  wire [     CW_BEAT_W-1:0] get_pkt_data;
  wire                      get_pkt_head;
  wire                      get_pkt_tail;
  wire                      get_pkt_end;
  /* verilator lint_off UNUSEDSIGNAL */
  // A record is always present when its tail is taken, and the checker verifies it.
  wire                      get_rec_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      get_rec_ready;
  wire                      get_rec_ntf;
  wire [      CW_CTX_W-1:0] get_rec_ctx;
  wire                      get_rec_irq;
  wire [       CW_NE_W-1:0] get_rec_entry;
  wire                      get_rec_inb;
  wire                      get_rel_valid;
  wire                      get_rel_epoch;
  wire                      rd_to_amo = s_rd_tag[CW_RSP_RD_AMO_BIT];

  cw_rsp_get u_get (
      .clk         (clk),
      .rst_n       (rst_n),
      .node_id     (node_id),
      .s_get_valid (to_get),
      .s_get_ready (get_ready),
      .s_get_hdr   (req_hdr),
      .s_get_frame (req_frame),
      .s_get_xlat  (req_xlat),
      .s_get_xepoch(req_xepoch),
      .s_get_inb   (req_inb),
      .s_get_mgmt  (req_mgmt),
      .m_rd_valid  (get_rd_valid),
      .m_rd_ready  (get_rd_ready),
      .m_rd_addr   (get_rd_addr),
      .m_rd_len    (get_rd_len),
      .m_rd_slot   (get_rd_slot),
      .s_rd_valid  (s_rd_valid && !rd_to_amo),
      .s_rd_data   (s_rd_data),
      .s_rd_resp   (s_rd_resp),
      .s_rd_last   (s_rd_last),
      .s_rd_slot   (s_rd_tag[CW_LAND_SLOT_W-1:0]),
      .m_pkt_valid (get_pkt_valid),
      .m_pkt_ready (source_ready[SOURCE_GET]),
      .m_pkt_data  (get_pkt_data),
      .m_pkt_head  (get_pkt_head),
      .m_pkt_tail  (get_pkt_tail),
      .m_pkt_end   (get_pkt_end),
      .m_rec_valid (get_rec_valid),
      .m_rec_ready (get_rec_ready),
      .m_rec_ntf   (get_rec_ntf),
      .m_rec_ctx   (get_rec_ctx),
      .m_rec_irq   (get_rec_irq),
      .m_rec_entry (get_rec_entry),
      .m_rec_inb   (get_rec_inb),
      .rel_valid   (get_rel_valid),
      .rel_epoch   (get_rel_epoch),
      .m_mr_valid  (m_mr_valid),
      .m_mr_ready  (m_mr_ready),
      .m_mr_addr   (m_mr_addr),
      .s_mr_valid  (s_mr_valid),
      .s_mr_data   (s_mr_data),
      .s_mr_err    (s_mr_err)
  );

  // Atomic engine
  wire                         amo_rd_valid;
  wire                         amo_rd_ready;
  wire [        CW_ADDR_W-1:0] amo_rd_addr;
  wire [   CW_HAZ_INDEX_W-1:0] amo_rd_entry;
  wire                         amo_pkt_valid;
  wire [        CW_BEAT_W-1:0] amo_pkt_data;
  wire                         amo_pkt_head;
  wire                         amo_pkt_tail;
  wire                         amo_rec_ntf;
  wire [         CW_CTX_W-1:0] amo_rec_ctx;
  wire                         amo_rec_irq;
  wire [          CW_NE_W-1:0] amo_rec_entry;
  wire                         amo_rec_inb;
  wire [2*RELEASE_COUNT_W-1:0] amo_rel_count;

  cw_rsp_amo u_amo (
      .clk         (clk),
      .rst_n       (rst_n),
      .node_id     (node_id),
      .s_amo_valid (amo_valid),
      .s_amo_ready (amo_ready),
      .s_amo_hdr   (amo_request[0+:CW_BEAT_W]),
      .s_amo_data  (amo_request[CW_BEAT_W+:CW_BEAT_W]),
      .s_amo_paddr (amo_paddr),
      .s_amo_xlat  (amo_xlat),
      .s_amo_xepoch(amo_xepoch),
      .s_amo_inb   (amo_inb),
      .m_rd_valid  (amo_rd_valid),
      .m_rd_ready  (amo_rd_ready),
      .m_rd_addr   (amo_rd_addr),
      .m_rd_entry  (amo_rd_entry),
      .s_rd_valid  (s_rd_valid && rd_to_amo),
      .s_rd_entry  (s_rd_tag[CW_HAZ_INDEX_W-1:0]),
      .s_rd_data   (s_rd_data),
      .s_rd_resp   (s_rd_resp),
      .m_wr_awvalid(m_wr_awvalid),
      .m_wr_awready(m_wr_awready),
      .m_wr_awaddr (m_wr_awaddr),
      .m_wr_awlen  (m_wr_awlen),
      .m_wr_awid   (m_wr_awid),
      .m_wr_wvalid (m_wr_wvalid),
      .m_wr_wready (m_wr_wready),
      .m_wr_wdata  (m_wr_wdata),
      .m_wr_wstrb  (m_wr_wstrb),
      .m_wr_wlast  (m_wr_wlast),
      .s_wr_bvalid (s_wr_bvalid),
      .s_wr_bid    (s_wr_bid),
      .s_wr_bresp  (s_wr_bresp),
      .m_pkt_valid (amo_pkt_valid),
      .m_pkt_ready (source_ready[SOURCE_AMO]),
      .m_pkt_data  (amo_pkt_data),
      .m_pkt_head  (amo_pkt_head),
      .m_pkt_tail  (amo_pkt_tail),
      .m_rec_ntf   (amo_rec_ntf),
      .m_rec_ctx   (amo_rec_ctx),
      .m_rec_irq   (amo_rec_irq),
      .m_rec_entry (amo_rec_entry),
      .m_rec_inb   (amo_rec_inb),
      .rel_count   (amo_rel_count),
      .cw_awvalid  (cw_awvalid),
      .cw_awaddr   (cw_awaddr),
      .cw_awlen    (cw_awlen),
      .cw_awslot   (cw_awslot),
      .cw_awblock  (cw_awblock),
      .cw_awfire   (cw_awfire),
      .cw_bvalid   (cw_bvalid),
      .cw_bid      (cw_bid)
  );

  // Merge whole packets
  wire [      SOURCES-1:0] source_valid = {amo_pkt_valid, get_pkt_valid, nack_valid};
  wire [SOURCES*PKT_W-1:0] source_beats;
  wire [      SOURCES-1:0] source_grant;
  reg                      open_reg;
  reg  [      SOURCES-1:0] owner_reg;
  wire                     out_ready;

  assign source_beats[SOURCE_NACK*PKT_W+:PKT_W] = {
    !nack_second_reg, nack_second_reg, nack_second_reg ? {CW_BEAT_W{1'b0}} : nack_head_beat
  };
  assign source_beats[SOURCE_GET*PKT_W+:PKT_W] = {get_pkt_head, get_pkt_tail, get_pkt_data};
  assign source_beats[SOURCE_AMO*PKT_W+:PKT_W] = {amo_pkt_head, amo_pkt_tail, amo_pkt_data};

  // Operation ends and records
  wire [SOURCES-1:0] source_end = {amo_pkt_tail, get_pkt_end, nack_second_reg};
  wire [SOURCES*RECORD_W-1:0] source_records;
  wire [RECORD_W-1:0] nack_rec = {nack_inb, 1'b0, {CW_CTX_W{1'b0}}, 1'b0, {CW_NE_W{1'b0}}};

  assign source_records[SOURCE_NACK*RECORD_W+:RECORD_W] = nack_rec;
  assign source_records[SOURCE_GET*RECORD_W+:RECORD_W] = {
    get_rec_inb, get_rec_ntf, get_rec_ctx, get_rec_irq, get_rec_entry
  };
  assign source_records[SOURCE_AMO*RECORD_W+:RECORD_W] = {
    amo_rec_inb, amo_rec_ntf, amo_rec_ctx, amo_rec_irq, amo_rec_entry
  };

  wire    [ SOURCES-1:0] select = open_reg ? owner_reg : source_grant;
  wire                   select_end = |(source_end & select);
  wire                   ends_room;
  wire                   select_valid = |(source_valid & select) && (open_reg || ends_room);
  wire                   select_take = select_valid && out_ready;
  reg     [RECORD_W-1:0] select_rec;
  reg     [   PKT_W-1:0] select_beat;
  integer                source;

  always @(*) begin
    select_beat = {PKT_W{1'b0}};
    select_rec  = {RECORD_W{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (select[source]) begin
        select_beat = select_beat | source_beats[source*PKT_W+:PKT_W];
        select_rec  = select_rec | source_records[source*RECORD_W+:RECORD_W];
      end
    end
  end

  wire select_tail = select_beat[CW_BEAT_W];

  cw_rr_arb #(
      .N(SOURCES)
  ) u_pkt_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (open_reg ? {SOURCES{1'b0}} : source_valid),
      .advance(select_take && !open_reg),
      .grant  (source_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg  <= 1'b0;
      owner_reg <= {SOURCES{1'b0}};
    end else if (select_take) begin
      open_reg  <= !select_tail;
      owner_reg <= select;
    end
  end

  assign source_ready  = select & {SOURCES{out_ready && (open_reg || ends_room)}};
  assign get_rec_ready = select_take && select_end && select[SOURCE_GET];

  // Register the output
  wire [PKT_W:0] out_beat;
  wire           pkt_out_valid;

  cw_skid #(
      .WIDTH(PKT_W + 1)
  ) u_pkt_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(select_valid),
      .s_ready(out_ready),
      .s_data ({select_end, select_beat}),
      .m_valid(pkt_out_valid),
      .m_ready(m_pkt_ready),
      .m_data (out_beat)
  );

  // Keep records of tails in the output stage
  // A packet starts only while the records and the queued notifications leave room for one
  // more, so neither queue can overflow and a tail never waits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                             rec_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [             RECORD_W-1:0] rec_out;
  wire                             out_end = out_beat[PKT_W];
  wire                             end_sent;
  wire [$clog2(QUEUE_DEPTH+1)-1:0] rec_count;
  wire [$clog2(QUEUE_DEPTH+1)-1:0] ntf_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                             rec_push_ready;
  wire                             ntf_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam integer COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam [COUNT_W:0] ENDS_MAX = QUEUE_DEPTH[COUNT_W:0];

  assign ends_room = ({1'b0, rec_count} + {1'b0, ntf_count}) < ENDS_MAX;

  cw_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_rec_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(select_take && select_end),
      .s_ready(rec_push_ready),
      .s_data (select_rec),
      .m_valid(rec_valid),
      .m_ready(end_sent),
      .m_data (rec_out),
      .count  (rec_count)
  );

  assign end_sent = m_pkt_valid && m_pkt_ready && out_end;

  // Drive no valid in reset
  assign m_pkt_valid = pkt_out_valid && rst_n;
  assign m_pkt_data = out_beat[0+:CW_BEAT_W];
  assign m_pkt_tail = out_beat[CW_BEAT_W];
  assign m_pkt_head = out_beat[CW_BEAT_W+1];
  assign m_pkt_abort = 1'b0;

  // Queue responder notifications
  wire rec_inb = rec_out[RECORD_W-1];
  wire rec_ntf = rec_out[RECORD_W-2];
  wire ntf_inb;
  wire ntf_out_valid;

  cw_fifo #(
      .WIDTH(RECORD_W - 1),
      .DEPTH(QUEUE_DEPTH)
  ) u_ntf_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(end_sent && rec_ntf),
      .s_ready(ntf_push_ready),
      .s_data ({rec_inb, rec_out[0+:RECORD_W-2]}),
      .m_valid(ntf_out_valid),
      .m_ready(m_ntf_ready),
      .m_data ({ntf_inb, m_ntf_ctx, m_ntf_irq, m_ntf_entry}),
      .count  (ntf_count)
  );

  assign m_ntf_valid = ntf_out_valid && rst_n;

  // Count open inbound operations per epoch
  // An operation ends when its last packet has left and its notification, if any, is taken.
  wire end_plain = end_sent && !rec_ntf;
  wire end_ntf = m_ntf_valid && m_ntf_ready;

  // Only the open flags are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OPEN_W-1:0] inb_count0;
  wire [OPEN_W-1:0] inb_count1;
  /* verilator lint_on UNUSEDSIGNAL */

  cw_epoch_count #(
      .COUNT_W(OPEN_W)
  ) u_inbound (
      .clk         (clk),
      .rst_n       (rst_n),
      .charge_valid(req_accept),
      .charge_epoch(inb_epoch),
      .extra_valid (1'b0),
      .extra_epoch (1'b0),
      .reply_valid (end_plain),
      .reply_epoch (rec_inb),
      .taken_valid (end_ntf),
      .taken_epoch (ntf_inb),
      .inb_open    (inb_open),
      .open0       (inb_count0),
      .open1       (inb_count1)
  );

  // Merge translation releases
  // Releases are passed one a cycle, and those that wait are counted.
  reg [PENDING_W-1:0] rel_pending0_reg;
  reg [PENDING_W-1:0] rel_pending1_reg;
  reg rel_valid_reg;
  reg rel_epoch_reg;
  wire [RELEASE_ADD_W-1:0] rel_add0 = {1'b0, amo_rel_count[0+:RELEASE_COUNT_W]} +
      {{(RELEASE_ADD_W - 1) {1'b0}}, fail_release && !fail_release_epoch} +
      {{(RELEASE_ADD_W - 1) {1'b0}}, get_rel_valid && !get_rel_epoch};
  wire [RELEASE_ADD_W-1:0] rel_add1 = {1'b0, amo_rel_count[RELEASE_COUNT_W+:RELEASE_COUNT_W]} +
      {{(RELEASE_ADD_W - 1) {1'b0}}, fail_release && fail_release_epoch} +
      {{(RELEASE_ADD_W - 1) {1'b0}}, get_rel_valid && get_rel_epoch};
  wire rel_emit = (rel_pending0_reg != {PENDING_W{1'b0}}) ||
      (rel_pending1_reg != {PENDING_W{1'b0}});
  wire rel_emit_new = (rel_pending0_reg == {PENDING_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      rel_pending0_reg <= {PENDING_W{1'b0}};
      rel_pending1_reg <= {PENDING_W{1'b0}};
      rel_valid_reg <= 1'b0;
      rel_epoch_reg <= 1'b0;
    end else begin
      rel_pending0_reg <= rel_pending0_reg + {{(PENDING_W - RELEASE_ADD_W) {1'b0}}, rel_add0} -
          {{(PENDING_W - 1) {1'b0}}, rel_emit && !rel_emit_new};
      rel_pending1_reg <= rel_pending1_reg + {{(PENDING_W - RELEASE_ADD_W) {1'b0}}, rel_add1} -
          {{(PENDING_W - 1) {1'b0}}, rel_emit && rel_emit_new};
      rel_valid_reg <= rel_emit;
      rel_epoch_reg <= rel_emit_new;
    end
  end

  assign m_rel_valid = rel_valid_reg;
  assign m_rel_epoch = rel_epoch_reg;

  // Count NACKs as they leave
  reg nack_tx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      nack_tx_reg <= 1'b0;
    end else begin
      nack_tx_reg <= m_pkt_valid && m_pkt_ready && m_pkt_head &&
          (m_pkt_data[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] == CW_PKT_NACK);
    end
  end

  assign nack_tx = nack_tx_reg;

  // Merge source reads
  wire [READERS-1:0] reader_valid = {amo_rd_valid, get_rd_valid};
  wire [READERS-1:0] reader_grant;
  wire rd_slot_ready;
  wire rd_take = (reader_valid != {READERS{1'b0}}) && rd_slot_ready;
  wire [READ_REQUEST_W-1:0] get_read = {
    get_rd_addr, get_rd_len, {{(CW_RD_TAG_W - CW_LAND_SLOT_W) {1'b0}}, get_rd_slot}
  };
  wire [READ_REQUEST_W-1:0] amo_read = {
    amo_rd_addr,
    {CW_AXI_LEN_W{1'b0}},
    RD_TAG_AMO | {{(CW_RD_TAG_W - CW_HAZ_INDEX_W) {1'b0}}, amo_rd_entry}
  };
  wire [READ_REQUEST_W-1:0] rd_out;
  wire rd_out_valid;

  cw_rr_arb #(
      .N(READERS)
  ) u_rd_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (reader_valid),
      .advance(rd_take),
      .grant  (reader_grant)
  );

  assign get_rd_ready = reader_grant[READER_GET] && rd_slot_ready;
  assign amo_rd_ready = reader_grant[READER_AMO] && rd_slot_ready;

  cw_skid #(
      .WIDTH(READ_REQUEST_W)
  ) u_rd_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rd_take),
      .s_ready(rd_slot_ready),
      .s_data (reader_grant[READER_AMO] ? amo_read : get_read),
      .m_valid(rd_out_valid),
      .m_ready(m_rd_ready),
      .m_data (rd_out)
  );

  assign m_rd_valid = rd_out_valid && rst_n;
  assign m_rd_addr  = rd_out[CW_AXI_LEN_W+CW_RD_TAG_W+:CW_ADDR_W];
  assign m_rd_len   = rd_out[CW_RD_TAG_W+:CW_AXI_LEN_W];
  assign m_rd_tag   = rd_out[0+:CW_RD_TAG_W];

endmodule
