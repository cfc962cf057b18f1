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
    cw_awblock,
    cw_awfire,
    cw_bvalid,
    cw_bid,
    nack_tx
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
  localparam integer RD_W = CW_ADDR_W + CW_AXI_LEN_W + CW_RD_TAG_W;
  localparam [CW_RD_TAG_W-1:0] RD_TAG_AMO = 1 << CW_RSP_RD_AMO_BIT;

  input wire clk;
  input wire rst_n;
  input wire [CW_NODE_W-1:0] node_id;
  input wire global_enable;
  input wire [CW_NUM_CTX-1:0] ctx_enable;
  input wire [CW_NUM_CTX-1:0] ctx_teardown;

  // Get and atomic requests from the request-VC ingress buffer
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
  input wire [1:0] s_rd_resp;
  input wire s_rd_last;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the owner bit and the slot or entry bits are ever set.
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
  input wire [1:0] s_wr_bresp;

  // Completer write gate
  input wire [CW_RSP_CMP_CLIENTS-1:0] cw_awvalid;
  input wire [CW_RSP_CMP_CLIENTS*CW_ADDR_W-1:0] cw_awaddr;
  input wire [CW_RSP_CMP_CLIENTS*CW_AXI_LEN_W-1:0] cw_awlen;
  output wire [CW_RSP_CMP_CLIENTS-1:0] cw_awblock;
  input wire [CW_RSP_CMP_CLIENTS-1:0] cw_awfire;
  input wire [CW_RSP_CMP_CLIENTS-1:0] cw_bvalid;
  input wire [CW_WR_SUB_ID_W-1:0] cw_bid;

  output wire nack_tx;

  // Assemble requests
  reg                  pend_reg;
  reg  [CW_BEAT_W-1:0] pend_hdr_reg;
  reg                  req_valid_reg;
  reg                  req_amo_reg;
  reg  [ CW_ERR_W-1:0] req_err_reg;
  reg  [CW_BEAT_W-1:0] req_hdr_reg;
  reg  [CW_BEAT_W-1:0] req_data_reg;
  wire                 req_go;

  assign s_req_ready = rst_n && (!req_valid_reg || req_go);

  // A request is its header beat and the beat after it. A head beat inside
  // an open request ends it as cut, as does an abort beat, and beats after
  // the second one of a longer packet are dropped.
  wire beat = s_req_valid && s_req_ready;
  wire emit = beat && pend_reg;
  wire emit_cut = s_req_head || s_req_abort;

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_reg <= 1'b0;
    end else if (beat) begin
      pend_reg <= s_req_head && !s_req_tail;
    end
  end

  always @(posedge clk) begin
    if (beat && s_req_head) begin
      pend_hdr_reg <= s_req_data;
    end
  end

  // Check the request in the specified order
  wire [CW_PKT_TYPE_W-1:0] check_type = pend_hdr_reg[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W];
  wire [CW_CTX_W-1:0] check_ctx = pend_hdr_reg[CW_HDR_DST_CTX_LSB+:CW_CTX_W];
  wire [CW_CMD_W-1:0] check_cmd = pend_hdr_reg[CW_HDR_CMD_LSB+:CW_CMD_W];
  wire [CW_LEN_W-1:0] check_len = pend_hdr_reg[CW_HDR_LEN_LSB+:CW_LEN_W];
  wire [CW_PAGE_W-1:0] check_src_low = pend_hdr_reg[CW_HDR_SRC_ADDR_LSB+:CW_PAGE_W];
  wire [CW_HAZ_WORD_LSB-1:0] check_dst_low = pend_hdr_reg[CW_HDR_DST_ADDR_LSB+:CW_HAZ_WORD_LSB];
  wire check_amo = (check_type == CW_PKT_AMO_REQ);
  wire check_amo_cmd = (check_cmd == CW_CMD_FADD) || (check_cmd == CW_CMD_SWAP) ||
      (check_cmd == CW_CMD_CAS);
  wire check_ctx_off = !ctx_enable[check_ctx] || ctx_teardown[check_ctx];
  wire check_unsupported = pend_hdr_reg[CW_HDR_MGMT_BIT] || (check_amo && !check_amo_cmd);

  // Refuse a request without the bypass flag, because no translation client
  // is attached yet. A translation result replaces this term.
  wire check_xlat_fault = !pend_hdr_reg[CW_HDR_BYPASS_BIT];

  wire [CW_LEN_W:0] check_src_low_wide = {{(CW_LEN_W + 1 - CW_PAGE_W) {1'b0}}, check_src_low};
  wire [CW_LEN_W:0] check_src_end = check_src_low_wide + {1'b0, check_len};
  wire check_bad_length = !check_amo &&
      ((check_len == {CW_LEN_W{1'b0}}) || (check_len > CW_MAX_LEN[CW_LEN_W-1:0]));
  wire check_page_cross = !check_amo && (check_src_end > CW_MAX_LEN[CW_LEN_W:0]);
  wire check_word_off = (check_dst_low != {CW_HAZ_WORD_LSB{1'b0}});
  wire check_half_off = (check_dst_low[CW_HAZ_WORD_LSB-2:0] != {(CW_HAZ_WORD_LSB - 1) {1'b0}});
  wire check_bad_align = check_amo && ((check_cmd == CW_CMD_CAS) ? check_half_off : check_word_off);

  reg [CW_ERR_W-1:0] check_err;

  always @(*) begin
    if (!global_enable) begin
      check_err = CW_ERR_NODE_DISABLED;
    end else if (check_ctx_off) begin
      check_err = CW_ERR_CTX_DISABLED;
    end else if (check_unsupported) begin
      check_err = CW_ERR_UNSUPPORTED;
    end else if (check_xlat_fault) begin
      check_err = CW_ERR_XLAT_FAULT;
    end else if (check_bad_length) begin
      check_err = CW_ERR_BAD_LENGTH;
    end else if (check_page_cross) begin
      check_err = CW_ERR_PAGE_CROSS;
    end else if (check_bad_align) begin
      check_err = CW_ERR_BAD_ALIGN;
    end else if (emit_cut) begin
      check_err = CW_ERR_READ;
    end else begin
      check_err = CW_ERR_NONE;
    end
  end

  // Hold the checked request until its queue takes it
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
    end else if (emit) begin
      req_valid_reg <= 1'b1;
    end else if (req_go) begin
      req_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      req_amo_reg  <= check_amo;
      req_err_reg  <= check_err;
      req_hdr_reg  <= pend_hdr_reg;
      req_data_reg <= s_req_data;
    end
  end

  // Dispatch to the NACK builder, the atomic engine or the get streamer
  wire nack_push_ready;
  wire amo_push_ready;
  wire get_ready;
  wire req_failed = (req_err_reg != CW_ERR_NONE);
  wire to_nack = req_valid_reg && req_failed;
  wire to_amo = req_valid_reg && !req_failed && req_amo_reg;
  wire to_get = req_valid_reg && !req_failed && !req_amo_reg;

  assign req_go = (to_nack && nack_push_ready) || (to_amo && amo_push_ready) ||
      (to_get && get_ready);

  // Build the NACK header
  reg [CW_BEAT_W-1:0] nack_hdr;

  always @(*) begin
    nack_hdr = {CW_BEAT_W{1'b0}};
    nack_hdr[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] = CW_PKT_NACK;
    nack_hdr[CW_HDR_DST_NODE_LSB+:CW_NODE_W] = req_hdr_reg[CW_HDR_SRC_NODE_LSB+:CW_NODE_W];
    nack_hdr[CW_HDR_SRC_NODE_LSB+:CW_NODE_W] = node_id;
    nack_hdr[CW_HDR_DST_CTX_LSB+:CW_CTX_W] = req_hdr_reg[CW_HDR_SRC_CTX_LSB+:CW_CTX_W];
    nack_hdr[CW_HDR_SRC_CTX_LSB+:CW_CTX_W] = req_hdr_reg[CW_HDR_DST_CTX_LSB+:CW_CTX_W];
    nack_hdr[CW_HDR_INC_LSB+:CW_INC_W] = req_hdr_reg[CW_HDR_INC_LSB+:CW_INC_W];
    nack_hdr[CW_HDR_IRQ_BIT] = req_hdr_reg[CW_HDR_IRQ_BIT];
    nack_hdr[CW_HDR_NTF_EN_LSB+:CW_NTF_EN_W] = req_hdr_reg[CW_HDR_NTF_EN_LSB+:CW_NTF_EN_W];
    nack_hdr[CW_HDR_CMD_LSB+:CW_CMD_W] = req_hdr_reg[CW_HDR_CMD_LSB+:CW_CMD_W];
    nack_hdr[CW_HDR_LEN_LSB+:CW_LEN_W] = req_hdr_reg[CW_HDR_LEN_LSB+:CW_LEN_W];
    nack_hdr[CW_HDR_DST_ADDR_LSB+:CW_ADDR_W] = req_hdr_reg[CW_HDR_DST_ADDR_LSB+:CW_ADDR_W];
    nack_hdr[CW_HDR_SRC_ADDR_LSB+:CW_ADDR_W] = req_hdr_reg[CW_HDR_SRC_ADDR_LSB+:CW_ADDR_W];
    nack_hdr[CW_HDR_TAG_LSB+:CW_TAG_W] = req_hdr_reg[CW_HDR_TAG_LSB+:CW_TAG_W];
    nack_hdr[CW_HDR_GEN_LSB+:CW_GEN_W] = req_hdr_reg[CW_HDR_GEN_LSB+:CW_GEN_W];
    nack_hdr[CW_HDR_ERR_LSB+:CW_ERR_W] = req_err_reg;
  end

  // Send each NACK as one flit
  wire                             nack_valid;
  wire [            CW_BEAT_W-1:0] nack_head_beat;
  wire                             nack_pop;
  wire [$clog2(QUEUE_DEPTH+1)-1:0] nack_count_unused;
  reg                              nack_second_reg;
  wire [              SOURCES-1:0] source_ready;

  cw_fifo #(
      .WIDTH(CW_BEAT_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_nack_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(to_nack),
      .s_ready(nack_push_ready),
      .s_data (nack_hdr),
      .m_valid(nack_valid),
      .m_ready(nack_pop),
      .m_data (nack_head_beat),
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
  wire                             amo_valid;
  wire                             amo_ready;
  wire [          2*CW_BEAT_W-1:0] amo_request;
  wire [$clog2(QUEUE_DEPTH+1)-1:0] amo_count_unused;

  cw_fifo #(
      .WIDTH(2 * CW_BEAT_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_amo_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(to_amo),
      .s_ready(amo_push_ready),
      .s_data ({req_data_reg, req_hdr_reg}),
      .m_valid(amo_valid),
      .m_ready(amo_ready),
      .m_data (amo_request),
      .count  (amo_count_unused)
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
  wire                      rd_to_amo = s_rd_tag[CW_RSP_RD_AMO_BIT];

  cw_rsp_get u_get (
      .clk        (clk),
      .rst_n      (rst_n),
      .node_id    (node_id),
      .s_get_valid(to_get),
      .s_get_ready(get_ready),
      .s_get_hdr  (req_hdr_reg),
      .m_rd_valid (get_rd_valid),
      .m_rd_ready (get_rd_ready),
      .m_rd_addr  (get_rd_addr),
      .m_rd_len   (get_rd_len),
      .m_rd_slot  (get_rd_slot),
      .s_rd_valid (s_rd_valid && !rd_to_amo),
      .s_rd_data  (s_rd_data),
      .s_rd_resp  (s_rd_resp),
      .s_rd_last  (s_rd_last),
      .s_rd_slot  (s_rd_tag[CW_LAND_SLOT_W-1:0]),
      .m_pkt_valid(get_pkt_valid),
      .m_pkt_ready(source_ready[SOURCE_GET]),
      .m_pkt_data (get_pkt_data),
      .m_pkt_head (get_pkt_head),
      .m_pkt_tail (get_pkt_tail)
  );

  // Atomic engine
  wire                      amo_rd_valid;
  wire                      amo_rd_ready;
  wire [     CW_ADDR_W-1:0] amo_rd_addr;
  wire [CW_HAZ_INDEX_W-1:0] amo_rd_entry;
  wire                      amo_pkt_valid;
  wire [     CW_BEAT_W-1:0] amo_pkt_data;
  wire                      amo_pkt_head;
  wire                      amo_pkt_tail;
  /* verilator lint_off UNUSEDSIGNAL */
  // NACKs are counted once, as they leave at m_pkt.
  wire                      amo_nack_tx;
  /* verilator lint_on UNUSEDSIGNAL */

  cw_rsp_amo u_amo (
      .clk         (clk),
      .rst_n       (rst_n),
      .node_id     (node_id),
      .s_amo_valid (amo_valid),
      .s_amo_ready (amo_ready),
      .s_amo_hdr   (amo_request[0+:CW_BEAT_W]),
      .s_amo_data  (amo_request[CW_BEAT_W+:CW_BEAT_W]),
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
      .cw_awvalid  (cw_awvalid),
      .cw_awaddr   (cw_awaddr),
      .cw_awlen    (cw_awlen),
      .cw_awblock  (cw_awblock),
      .cw_awfire   (cw_awfire),
      .cw_bvalid   (cw_bvalid),
      .cw_bid      (cw_bid),
      .nack_tx     (amo_nack_tx)
  );

  // Merge packets, one whole packet per grant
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

  wire    [SOURCES-1:0] select = open_reg ? owner_reg : source_grant;
  wire                  select_valid = |(source_valid & select);
  wire                  select_take = select_valid && out_ready;
  reg     [  PKT_W-1:0] select_beat;
  integer               source;

  always @(*) begin
    select_beat = {PKT_W{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (select[source]) begin
        select_beat = select_beat | source_beats[source*PKT_W+:PKT_W];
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

  assign source_ready = select & {SOURCES{out_ready}};

  // Register the output
  wire [PKT_W-1:0] out_beat;
  wire             pkt_out_valid;

  cw_skid #(
      .WIDTH(PKT_W)
  ) u_pkt_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(select_valid),
      .s_ready(out_ready),
      .s_data (select_beat),
      .m_valid(pkt_out_valid),
      .m_ready(m_pkt_ready),
      .m_data (out_beat)
  );

  // Drive no valid in reset
  assign m_pkt_valid = pkt_out_valid && rst_n;
  assign m_pkt_data  = out_beat[0+:CW_BEAT_W];
  assign m_pkt_tail  = out_beat[CW_BEAT_W];
  assign m_pkt_head  = out_beat[CW_BEAT_W+1];
  assign m_pkt_abort = 1'b0;

  // Count each NACK as its head leaves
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

  // Merge reads of the get streamer and the atomic engine
  wire [READERS-1:0] reader_valid = {amo_rd_valid, get_rd_valid};
  wire [READERS-1:0] reader_grant;
  wire rd_slot_ready;
  wire rd_take = (reader_valid != {READERS{1'b0}}) && rd_slot_ready;
  wire [RD_W-1:0] get_read = {
    get_rd_addr, get_rd_len, {{(CW_RD_TAG_W - CW_LAND_SLOT_W) {1'b0}}, get_rd_slot}
  };
  wire [RD_W-1:0] amo_read = {
    amo_rd_addr,
    {CW_AXI_LEN_W{1'b0}},
    RD_TAG_AMO | {{(CW_RD_TAG_W - CW_HAZ_INDEX_W) {1'b0}}, amo_rd_entry}
  };
  wire [RD_W-1:0] rd_out;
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
      .WIDTH(RD_W)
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
