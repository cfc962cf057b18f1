// Requester unit testbench

module cw_req_tb;
  import cw_req_tb_pkg::*;

  `include "cw_rma_defs.vh"

  typedef enum int {
    EXPECT_PACKET,
    EXPECT_ERROR,
    EXPECT_EITHER,
    EXPECT_MARKER
  } expect_t;

  typedef enum int {
    NTF_NONE,
    NTF_REQ,
    NTF_ERR,
    NTF_MAYBE
  } ntf_t;

  typedef enum int {
    OPEN,
    SENDING,
    SENT,
    REPORTED,
    MUST_REPORT,
    LOST
  } status_t;

  typedef enum int {
    KIND_PUT,
    KIND_IMM,
    KIND_GET,
    KIND_AMO,
    KIND_NTF,
    KIND_MARK,
    KIND_SEND
  } kind_t;

  typedef struct {
    kind_t        kind;
    bit           immediate;
    logic [166:0] entry;
    logic [511:0] message;
    logic [47:0]  source;
    logic [47:0]  physical;
    logic [47:0]  destination;
    int           length;
    expect_t      expected;
    logic [3:0]   error_code;
    logic [47:0]  error_address;
    logic [7:0]   tag;
    int           beats;
    logic [31:0]  bad_chunks;
    status_t      status;
    ntf_t         ntf;
    bit           ntf_done;
    logic [7:0]   ntf_ctx;
    logic         ntf_irq;
    logic [127:0] ntf_entry;
    logic [127:0] ntf_read_error;
  } command_t;

  localparam longint WatchdogCycles = 20000;

  // Clock and reset
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   driver_rst_n = 1'b0;
  longint cycle = 0;

  always #1.302 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Configuration
  logic [11:0] node_id;
  logic [255:0] ctx_priv;
  logic [2047:0] ctx_incarnation;

  // Design under test
  wire s_cmd_valid;
  wire s_cmd_ready;
  wire [166:0] s_cmd_data;
  wire m_rd_valid;
  wire m_rd_ready;
  wire [47:0] m_rd_addr;
  wire [7:0] m_rd_len;
  wire [7:0] m_rd_tag;
  wire s_rd_valid;
  wire [255:0] s_rd_data;
  wire [1:0] s_rd_resp;
  wire s_rd_last;
  wire [7:0] s_rd_tag;
  wire m_pkt_valid;
  wire m_pkt_ready;
  wire [255:0] m_pkt_data;
  wire m_pkt_head;
  wire m_pkt_tail;
  wire m_pkt_abort;
  wire err_valid;
  wire [3:0] err_code;
  wire [7:0] err_ctx;
  wire [11:0] err_node;
  wire [2:0] err_cmd;
  wire [47:0] err_addr;
  wire tag_avail;
  wire [7:0] tag_id;
  wire [7:0] tag_gen;
  wire tag_take;
  wire [7:0] tag_ctx;
  wire [2:0] tag_cmd;
  wire [11:0] tag_node;
  wire [7:0] tag_peer_ctx;
  wire [47:0] tag_addr;
  wire [12:0] tag_len;
  wire [63:0] tag_msg;
  wire tag_irq;
  wire [2:0] tag_ntf_en;
  wire tag_sent_valid;
  wire [7:0] tag_sent_tag;
  wire tag_bypass;
  wire lk_valid;
  wire lk_ready;
  wire [35:0] lk_page;
  wire [7:0] lk_ctx;
  wire lk_read;
  wire lk_write;
  wire res_valid;
  wire res_ready;
  wire [35:0] res_frame;
  wire res_fault;
  wire res_epoch;
  wire rel_valid;
  wire rel_epoch;
  wire ntf_valid;
  wire ntf_ready;
  wire [7:0] ntf_ctx;
  wire ntf_irq;
  wire [127:0] ntf_entry;
  logic [255:0] ctx_teardown = '0;
  wire td_marker_done;

  cw_req dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .node_id        (node_id),
      .ctx_priv       (ctx_priv),
      .ctx_incarnation(ctx_incarnation),
      .s_cmd_valid    (s_cmd_valid),
      .s_cmd_ready    (s_cmd_ready),
      .s_cmd_data     (s_cmd_data),
      .m_rd_valid     (m_rd_valid),
      .m_rd_ready     (m_rd_ready),
      .m_rd_addr      (m_rd_addr),
      .m_rd_len       (m_rd_len),
      .m_rd_tag       (m_rd_tag),
      .s_rd_valid     (s_rd_valid),
      .s_rd_data      (s_rd_data),
      .s_rd_resp      (s_rd_resp),
      .s_rd_last      (s_rd_last),
      .s_rd_tag       (s_rd_tag),
      .m_pkt_valid    (m_pkt_valid),
      .m_pkt_ready    (m_pkt_ready),
      .m_pkt_data     (m_pkt_data),
      .m_pkt_head     (m_pkt_head),
      .m_pkt_tail     (m_pkt_tail),
      .m_pkt_abort    (m_pkt_abort),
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
      .tag_ntf_en     (tag_ntf_en),
      .tag_sent_valid (tag_sent_valid),
      .tag_sent_tag   (tag_sent_tag),
      .err_valid      (err_valid),
      .err_code       (err_code),
      .err_ctx        (err_ctx),
      .err_node       (err_node),
      .err_cmd        (err_cmd),
      .err_addr       (err_addr),
      .m_lk_valid     (lk_valid),
      .m_lk_ready     (lk_ready),
      .m_lk_page      (lk_page),
      .m_lk_ctx       (lk_ctx),
      .m_lk_read      (lk_read),
      .m_lk_write     (lk_write),
      .s_res_valid    (res_valid),
      .s_res_ready    (res_ready),
      .s_res_frame    (res_frame),
      .s_res_fault    (res_fault),
      .s_res_epoch    (res_epoch),
      .m_rel_valid    (rel_valid),
      .m_rel_epoch    (rel_epoch),
      .tag_bypass     (tag_bypass),
      .m_ntf_valid    (ntf_valid),
      .m_ntf_ready    (ntf_ready),
      .m_ntf_ctx      (ntf_ctx),
      .m_ntf_irq      (ntf_irq),
      .m_ntf_entry    (ntf_entry),
      .ctx_teardown   (ctx_teardown),
      .td_marker_done (td_marker_done)
  );

  cw_req_ntf_sink ntf_sink (
      .clk      (clk),
      .rst_n    (rst_n),
      .ntf_valid(ntf_valid),
      .ntf_ready(ntf_ready),
      .ntf_ctx  (ntf_ctx),
      .ntf_irq  (ntf_irq),
      .ntf_entry(ntf_entry)
  );

  cw_req_tlb_model tlb_model (
      .clk      (clk),
      .rst_n    (rst_n),
      .lk_valid (lk_valid),
      .lk_ready (lk_ready),
      .lk_page  (lk_page),
      .lk_ctx   (lk_ctx),
      .lk_read  (lk_read),
      .lk_write (lk_write),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_frame(res_frame),
      .res_fault(res_fault),
      .res_epoch(res_epoch),
      .rel_valid(rel_valid),
      .rel_epoch(rel_epoch)
  );

  cw_req_cmd_driver command_driver (
      .clk      (clk),
      .rst_n    (driver_rst_n),
      .dut_rst_n(rst_n),
      .cmd_valid(s_cmd_valid),
      .cmd_ready(s_cmd_ready),
      .cmd_data (s_cmd_data)
  );

  cw_req_rd_model read_model (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_valid  (m_rd_valid),
      .rd_ready  (m_rd_ready),
      .rd_addr   (m_rd_addr),
      .rd_len    (m_rd_len),
      .rd_tag    (m_rd_tag),
      .beat_valid(s_rd_valid),
      .beat_data (s_rd_data),
      .beat_resp (s_rd_resp),
      .beat_last (s_rd_last),
      .beat_tag  (s_rd_tag)
  );

  cw_req_pkt_sink packet_sink (
      .clk      (clk),
      .rst_n    (rst_n),
      .pkt_valid(m_pkt_valid),
      .pkt_ready(m_pkt_ready),
      .pkt_data (m_pkt_data),
      .pkt_head (m_pkt_head),
      .pkt_tail (m_pkt_tail),
      .pkt_abort(m_pkt_abort)
  );

  cw_req_tag_model tag_model (
      .clk           (clk),
      .rst_n         (rst_n),
      .tag_avail     (tag_avail),
      .tag_id        (tag_id),
      .tag_gen       (tag_gen),
      .tag_take      (tag_take),
      .tag_ctx       (tag_ctx),
      .tag_cmd       (tag_cmd),
      .tag_node      (tag_node),
      .tag_peer_ctx  (tag_peer_ctx),
      .tag_addr      (tag_addr),
      .tag_len       (tag_len),
      .tag_msg       (tag_msg),
      .tag_irq       (tag_irq),
      .tag_ntf_en    (tag_ntf_en),
      .tag_sent_valid(tag_sent_valid),
      .tag_sent_tag  (tag_sent_tag)
  );

  // Reference model state
  command_t commands[$];
  int source_page_owner[longint unsigned];
  int oldest_open = 0;
  int ntf_oldest = 0;
  int ctx_pool = 0;
  int management_percent = 20;
  longint notifications = 0;
  longint markers_done = 0;
  int lost_limit = 0;
  longint unsigned page_counter = 0;
  string test_name = "random_long";
  int unsigned seed = 1;

  // Scoreboard state
  int current = -1;
  int beat_index = 0;
  logic [255:0] held_beat;
  bit sent_partial = 0;
  longint last_progress = 0;
  longint first_beat_cycle = -1;
  longint last_beat_cycle = -1;
  longint payload_bytes = 0;
  longint packets_done = 0;
  longint errors_reported = 0;
  longint aborts_seen = 0;
  longint extra_read_beats = 0;
  int get_atomic_percent = 0;
  int translate_percent = 0;
  int fault_percent = 0;
  longint gets_sent = 0;
  longint atomics_sent = 0;
  longint sends_sent = 0;

  // Return the number of payload beats of a put
  function automatic int payload_beats(input logic [47:0] destination, input int length);
    return (int'(destination[4:0]) + length + 31) / 32;
  endfunction

  // Build the expected outcome of a command
  function automatic void predict_outcome(inout command_t c);
    c.bad_chunks = '0;
    c.error_code = CW_ERR_NONE;
    c.error_address = c.destination;
    c.expected = EXPECT_PACKET;
    c.status = OPEN;
    c.immediate = (c.kind == KIND_IMM);
    if (c.kind == KIND_MARK) begin
      c.beats = 0;
      c.expected = EXPECT_MARKER;
      return;
    end
    if (c.kind == KIND_NTF) begin
      c.beats = 2;
      return;
    end
    if (c.kind == KIND_SEND) begin
      c.beats = 4;
      return;
    end
    if (c.entry[CW_CQ_MGMT_BIT] && c.kind != KIND_IMM && c.kind != KIND_GET) begin
      c.beats      = 2;
      c.expected   = EXPECT_ERROR;
      c.error_code = CW_ERR_UNSUPPORTED;
      return;
    end
    if (c.kind == KIND_IMM) begin
      c.beats = 2;
      if (c.length == 0 || c.length > 8 || int'(c.destination[2:0]) + c.length > 8 ||
          (c.entry[CW_CQ_MGMT_BIT] && (c.length != 4 || c.destination[1:0] != 0))) begin
        c.expected   = EXPECT_ERROR;
        c.error_code = CW_ERR_BAD_LENGTH;
      end
      return;
    end
    if (c.kind == KIND_AMO) begin
      c.beats = 2;
      if (c.entry[CW_CQ_CMD_LSB+:3] == CW_CMD_CAS ? c.destination[1:0] != 0 :
          c.destination[2:0] != 0) begin
        c.expected   = EXPECT_ERROR;
        c.error_code = CW_ERR_BAD_ALIGN;
      end
      return;
    end
    c.beats = (c.kind == KIND_GET) ? 2 : 2 + payload_beats(c.destination, c.length);
    c.beats += c.beats % 2;
    if (c.length == 0 || c.length > CW_MAX_LEN ||
        (c.entry[CW_CQ_MGMT_BIT] && (c.length != 4 || c.source[1:0] != 0))) begin
      c.expected   = EXPECT_ERROR;
      c.error_code = CW_ERR_BAD_LENGTH;
    end else if (int'(c.source[11:0]) + c.length > 4096) begin
      c.expected      = EXPECT_ERROR;
      c.error_code    = CW_ERR_PAGE_CROSS;
      c.error_address = c.source;
    end else if (int'(c.destination[11:0]) + c.length > 4096) begin
      c.expected   = EXPECT_ERROR;
      c.error_code = CW_ERR_PAGE_CROSS;
    end else if (c.kind == KIND_PUT && !c.entry[CW_CQ_BYPASS_BIT]) begin
      lookup_t l;
      l.page = c.source[47:12];
      l.ctx  = c.entry[CW_CQ_SRC_CTX_LSB+:8];
      tlb_model.expected.push_back(l);
      if (!tlb_model.owner.exists(
              longint'(c.source[47:12])
          ) || tlb_model.owner[longint'(c.source[47:12])] != int'(l.ctx)) begin
        c.expected      = EXPECT_ERROR;
        c.error_code    = CW_ERR_XLAT_FAULT;
        c.error_address = c.source;
        return;
      end
    end
    if (c.expected == EXPECT_PACKET && c.kind == KIND_PUT) begin
      logic [47:0] beat_address;
      beat_address = {c.source[47:5], 5'd0};
      while (beat_address < c.source + 48'(c.length)) begin
        if (bad_beat.exists(longint'(beat_address[47:5])))
          c.bad_chunks[5'(beat_address[47:8]-c.source[47:8])] = 1'b1;
        beat_address += 48'd32;
      end
      if (c.bad_chunks[0]) begin
        c.expected      = EXPECT_ERROR;
        c.error_code    = CW_ERR_READ;
        c.error_address = c.source;
      end else if (c.bad_chunks != 0) begin
        c.expected = EXPECT_EITHER;
      end
    end
  endfunction

  // Return the notification entry of a command, with the phase bit clear
  function automatic logic [127:0] notification_entry(input command_t c, input logic [1:0] kind,
                                                      input logic [3:0] code);
    logic [127:0] e;
    logic [  2:0] command;
    command = c.entry[CW_CQ_CMD_LSB+:3];
    e = '0;
    e[CW_NE_PEER_NODE_LSB+:12] = c.entry[CW_CQ_DST_NODE_LSB+:12];
    e[CW_NE_PEER_CTX_LSB+:8] = c.entry[CW_CQ_DST_CTX_LSB+:8];
    e[CW_NE_CMD_LSB+:3] = command;
    e[CW_NE_KIND_LSB+:2] = kind;
    e[CW_NE_LEN_LSB+:13] = (c.kind == KIND_IMM) ? 13'(c.length[3:0]) : 13'(c.length);
    if (c.kind == KIND_SEND) begin
      e[CW_NE_DATA_LSB+:64] = c.message[63:0];
      if (kind == CW_NE_KIND_ERR) e[CW_NE_AUX_LSB+:8] = 8'(code);
    end else if (kind == CW_NE_KIND_ERR) begin
      e[CW_NE_DATA_LSB+:64] = 64'(c.destination);
      e[CW_NE_AUX_LSB+:8]   = 8'(code);
    end else if (c.kind == KIND_NTF) begin
      e[CW_NE_DATA_LSB+:64] = c.entry[CW_CD_NTF_VALUE_LSB+:64];
      e[CW_NE_AUX_LSB+:8]   = c.entry[CW_CD_NTF_VALUE8_LSB+:8];
    end else begin
      e[CW_NE_DATA_LSB+:64] = 64'((c.kind == KIND_PUT) ? c.source : c.destination);
    end
    return e;
  endfunction

  // Predict the outcome and the notification of a command
  function automatic void predict(inout command_t c);
    logic [7:0] source_ctx;
    source_ctx = c.entry[CW_CQ_SRC_CTX_LSB+:8];
    if (c.kind != KIND_MARK && ctx_teardown[source_ctx]) begin
      c.bad_chunks    = '0;
      c.expected      = EXPECT_ERROR;
      c.error_code    = CW_ERR_ABORTED;
      c.error_address = c.destination;
      c.status        = OPEN;
      c.immediate     = 0;
      c.beats         = 2;
    end else predict_outcome(c);
    c.ntf_done = 0;
    c.ntf_ctx = source_ctx;
    c.ntf_irq = c.entry[CW_CQ_IRQ_BIT];
    c.ntf_read_error = notification_entry(c, CW_NE_KIND_ERR, CW_ERR_READ);
    case (c.expected)
      EXPECT_ERROR: begin
        c.ntf = NTF_ERR;
        c.ntf_entry = notification_entry(c, CW_NE_KIND_ERR, c.error_code);
      end
      EXPECT_EITHER: c.ntf = NTF_MAYBE;
      EXPECT_PACKET: begin
        c.ntf = c.entry[CW_CQ_NTF_EN_LSB+CW_NTF_EN_REQ] ? NTF_REQ : NTF_NONE;
        c.ntf_entry = notification_entry(c, CW_NE_KIND_REQ, 4'd0);
      end
      default: c.ntf = NTF_NONE;
    endcase
  endfunction

  // Fill the routing fields of a command queue entry
  function automatic logic [166:0] random_entry(input logic [2:0] command);
    logic [166:0] entry;
    logic [7:0] source_ctx;
    bit is_immediate;
    is_immediate = (command == CW_CMD_IMM_PUT);
    entry = 167'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    source_ctx = (ctx_pool > 0) ? 8'($urandom % ctx_pool) : 8'($urandom);
    entry[CW_CQ_KIND_LSB+:CW_CQ_KIND_W] = CW_CQ_KIND_CMD;
    entry[CW_CQ_CMD_LSB+:3] = command;
    entry[CW_CQ_SRC_CTX_LSB+:8] = source_ctx;
    entry[CW_CQ_BYPASS_BIT] = 1'b1;
    entry[CW_CQ_MGMT_BIT] = (is_immediate || command == CW_CMD_GET) && ctx_priv[source_ctx] &&
        chance(management_percent);
    return entry;
  endfunction

  // Queue one put
  task automatic put(input logic [47:0] source, input logic [47:0] destination, input int length);
    command_t c;
    c.kind = KIND_PUT;
    c.entry = random_entry(CW_CMD_PUT);
    c.entry[CW_CD_SRC_ADDR_LSB+:48] = source;
    c.entry[CW_CD_DST_ADDR_LSB+:48] = destination;
    c.entry[CW_CD_LEN_LSB+:13] = 13'(length);
    c.source = source;
    c.physical = source;
    c.destination = destination;
    c.length = length;
    if (chance(translate_percent)) begin
      logic [7:0] source_ctx;
      source_ctx = c.entry[CW_CQ_SRC_CTX_LSB+:8];
      c.entry[CW_CQ_BYPASS_BIT] = 1'b0;
      c.physical = {tlb_model.frame_of(source[47:12]), source[11:0]};
      if (!chance(fault_percent)) tlb_model.owner[longint'(source[47:12])] = int'(source_ctx);
      else if (chance(50)) tlb_model.owner[longint'(source[47:12])] = int'(8'(source_ctx + 8'd1));
    end
    predict(c);
    source_page_owner[longint'(source[47:12])] = commands.size();
    source_page_owner[longint'(c.physical[47:12])] = commands.size();
    commands.push_back(c);
    command_driver.push(c.entry);
  endtask

  // Queue one immediate put
  task automatic immediate(input logic [47:0] destination, input int length);
    command_t c;
    c.kind = KIND_IMM;
    c.entry = random_entry(CW_CMD_IMM_PUT);
    c.entry[CW_CD_IMM_ADDR_LSB+:48] = destination;
    c.entry[CW_CD_IMM_LEN_LSB+:4] = 4'(length);
    c.source = '0;
    c.destination = destination;
    c.length = length;
    predict(c);
    commands.push_back(c);
    command_driver.push(c.entry);
  endtask

  // Queue one get, whose source is read only at the remote node
  task automatic get(input logic [47:0] source, input logic [47:0] destination, input int length);
    command_t c;
    c.kind = KIND_GET;
    c.entry = random_entry(CW_CMD_GET);
    c.entry[CW_CD_SRC_ADDR_LSB+:48] = source;
    c.entry[CW_CD_DST_ADDR_LSB+:48] = destination;
    c.entry[CW_CD_LEN_LSB+:13] = 13'(length);
    c.source = source;
    c.destination = destination;
    c.length = length;
    predict(c);
    commands.push_back(c);
    command_driver.push(c.entry);
  endtask

  // Queue one atomic
  task automatic atomic(input logic [2:0] command, input logic [47:0] target);
    command_t c;
    c.kind = KIND_AMO;
    c.entry = random_entry(command);
    c.entry[CW_CD_AMO_ADDR_LSB+:48] = target;
    c.source = '0;
    c.destination = target;
    c.length = (command == CW_CMD_CAS) ? 4 : 8;
    predict(c);
    commands.push_back(c);
    command_driver.push(c.entry);
  endtask

  // Queue one notification put
  task automatic notification_put();
    command_t c;
    c.kind = KIND_NTF;
    c.entry = random_entry(CW_CMD_NTF_PUT);
    c.source = '0;
    c.physical = '0;
    c.destination = '0;
    c.length = 0;
    predict(c);
    commands.push_back(c);
    command_driver.push(c.entry);
  endtask

  // Queue a management immediate put or get from a privileged context
  task automatic management(input bit is_get, input logic [47:0] address, input int length);
    command_t c;
    int source_ctx;
    source_ctx = 0;
    while (!ctx_priv[source_ctx]) source_ctx++;
    c.kind = is_get ? KIND_GET : KIND_IMM;
    c.entry = random_entry(is_get ? CW_CMD_GET : CW_CMD_IMM_PUT);
    c.entry[CW_CQ_SRC_CTX_LSB+:8] = 8'(source_ctx);
    c.entry[CW_CQ_MGMT_BIT] = 1'b1;
    c.destination = is_get ? destination_address(random_range(0, 4088)) : address;
    c.source = is_get ? address : '0;
    c.physical = c.source;
    c.length = length;
    if (is_get) begin
      c.entry[CW_CD_SRC_ADDR_LSB+:48] = c.source;
      c.entry[CW_CD_DST_ADDR_LSB+:48] = c.destination;
      c.entry[CW_CD_LEN_LSB+:13] = 13'(length);
    end else begin
      c.entry[CW_CD_IMM_ADDR_LSB+:48] = c.destination;
      c.entry[CW_CD_IMM_LEN_LSB+:4]   = 4'(length);
    end
    predict(c);
    commands.push_back(c);
    command_driver.push(c.entry);
  endtask

  // Queue a put with the management bit, which the requester refuses
  task automatic management_put();
    command_t c;
    c.kind = KIND_PUT;
    c.entry = random_entry(CW_CMD_PUT);
    c.entry[CW_CQ_MGMT_BIT] = 1'b1;
    c.source = source_address(0);
    c.physical = c.source;
    c.destination = destination_address(0);
    c.length = 4;
    c.entry[CW_CD_SRC_ADDR_LSB+:48] = c.source;
    c.entry[CW_CD_DST_ADDR_LSB+:48] = c.destination;
    c.entry[CW_CD_LEN_LSB+:13] = 13'd4;
    predict(c);
    commands.push_back(c);
    command_driver.push(c.entry);
  endtask

  // Queue a teardown marker of a context
  task automatic marker(input logic [7:0] ctx);
    command_t c;
    c.kind = KIND_MARK;
    c.entry = '0;
    c.entry[CW_CQ_KIND_LSB+:CW_CQ_KIND_W] = CW_CQ_KIND_MARKER;
    c.entry[CW_CQ_SRC_CTX_LSB+:8] = ctx;
    c.source = '0;
    c.physical = '0;
    c.destination = '0;
    c.length = 0;
    predict(c);
    commands.push_back(c);
    command_driver.push(c.entry);
  endtask

  // Return a fresh source page with a chosen page offset
  function automatic logic [47:0] source_address(input int offset);
    logic [35:0] page;
    page = {12'($urandom), 24'(page_counter)};
    page_counter += 2;
    return {page, 12'(offset)};
  endfunction

  function automatic logic [47:0] destination_address(input int offset);
    return {36'({$urandom, $urandom}), 12'(offset)};
  endfunction

  // Return a page offset with a given 32-byte alignment that keeps a length inside the page
  function automatic int aligned_offset(input int alignment, input int length);
    int slots;
    if (alignment + length > 4096) return alignment;
    slots = (4096 - alignment - length) / 32;
    return alignment + 32 * int'($urandom % (slots + 1));
  endfunction

  function automatic int random_length();
    case ($urandom % 8)
      0: return random_range(1, 32);
      1: return random_range(1, 300);
      2: return random_range(200, 1100);
      3: return random_range(1, 4096);
      4: return 4096;
      5: return random_range(3000, 4096);
      default: return random_range(1, 600);
    endcase
  endfunction

  // Queue a random get or atomic
  task automatic random_get_atomic(input int origin_error_percent);
    if (chance(50)) begin
      int length;
      logic [47:0] source;
      logic [47:0] destination;
      length = random_length();
      source = destination_address(random_range(0, 4096 - length));
      destination = destination_address(random_range(0, 4096 - length));
      if (chance(origin_error_percent)) begin
        case ($urandom % 5)
          0: length = 0;
          1: length = random_range(4097, 8191);
          2: source[11:0] = 12'(random_range(4097 - length, 4095));
          3: destination[11:0] = 12'(random_range(4097 - length, 4095));
          default: begin
            source[11:0] = 12'(random_range(4097 - length, 4095));
            destination[11:0] = 12'(random_range(4097 - length, 4095));
          end
        endcase
        if (length == 4096 && source[11:0] == 0 && destination[11:0] == 0) length = 4097;
      end
      get(source, destination, length);
    end else begin
      logic [ 2:0] command;
      logic [47:0] target;
      command = (chance(34)) ? CW_CMD_FADD : (chance(50) ? CW_CMD_SWAP : CW_CMD_CAS);
      target  = destination_address(random_range(0, 4095));
      if (chance(origin_error_percent)) begin
        if (command == CW_CMD_CAS) target[1:0] = 2'(random_range(1, 3));
        else target[2:0] = 3'(random_range(1, 7));
      end else begin
        target[1:0] = 2'b00;
        if (command != CW_CMD_CAS) target[2] = 1'b0;
      end
      atomic(command, target);
    end
  endtask

  // Queue a random put or immediate put, with the given error rates, and
  // in a share of the cases a get or atomic
  task automatic random_command(input int immediate_percent, input int origin_error_percent,
                                input int read_error_percent);
    if (chance(send_percent)) send_message();
    else if (chance(get_atomic_percent)) random_get_atomic(origin_error_percent);
    else if (chance(get_atomic_percent / 3)) notification_put();
    else if (chance(immediate_percent)) begin
      int length;
      logic [47:0] destination;
      destination = destination_address(random_range(0, 4095));
      length = random_range(1, 8 - int'(destination[2:0]));
      if (chance(origin_error_percent))
        length = chance(30) ? 0 : random_range(9 - int'(destination[2:0]), 15);
      immediate(destination, length);
    end else begin
      int length;
      logic [47:0] source;
      logic [47:0] destination;
      length = random_length();
      source = source_address(random_range(0, 4096 - length));
      destination = destination_address(random_range(0, 4096 - length));
      if (chance(origin_error_percent)) begin
        case ($urandom % 4)
          0: length = 0;
          1: length = random_range(4097, 8191);
          2: source[11:0] = 12'(random_range(4097 - length, 4095));
          default: destination[11:0] = 12'(random_range(4097 - length, 4095));
        endcase
        if (length == 4096 && source[11:0] == 0 && destination[11:0] == 0) length = 4097;
      end else if (chance(read_error_percent)) begin
        mark_bad(source + 48'(random_range(0, length - 1)));
      end
      put(source, destination, length);
    end
  endtask

  // Mark the source beat holding an address as failing
  function automatic void mark_bad(input logic [47:0] address);
    logic [47:0] physical;
    physical = {tlb_model.frame_of(address[47:12]), address[11:0]};
    bad_beat[longint'(address[47:5])] = 1;
    bad_beat[longint'(physical[47:5])] = 1;
  endfunction

  function automatic bit all_resolved();
    while (oldest_open < commands.size()
           && commands[oldest_open].status inside {SENT, REPORTED, LOST})
    oldest_open++;
    return oldest_open == commands.size();
  endfunction

  // Compare one header field
  function automatic void check_field(input string name, input logic [63:0] seen,
                                      input logic [63:0] expected, input int index);
    if (seen !== expected)
      report_error($sformatf(
                   "command %0d header %s 0x%0h, expected 0x%0h", index, name, seen, expected));
  endfunction

  // Return the packet type of a command
  function automatic logic [3:0] packet_type(input int index);
    case (commands[index].kind)
      KIND_PUT: return CW_PKT_PUT;
      KIND_IMM: return CW_PKT_IMM_PUT;
      KIND_GET: return CW_PKT_GET_REQ;
      KIND_NTF: return CW_PKT_NTF_PUT;
      KIND_SEND: return CW_PKT_SEND;
      default:  return CW_PKT_AMO_REQ;
    endcase
  endfunction

  // Compare the header beat against a command
  function automatic void check_header(input logic [255:0] beat, input int index);
    command_t c;
    logic [7:0] source_ctx;
    bit is_send;
    c = commands[index];
    source_ctx = c.entry[CW_CQ_SRC_CTX_LSB+:8];
    is_send = (c.kind == KIND_SEND);
    check_field("TYPE", 64'(beat[CW_HDR_TYPE_LSB+:4]), 64'(packet_type(index)), index);
    check_field("DST_NODE", 64'(beat[CW_HDR_DST_NODE_LSB+:12]),
                64'(c.entry[CW_CQ_DST_NODE_LSB+:12]), index);
    check_field("SRC_NODE", 64'(beat[CW_HDR_SRC_NODE_LSB+:12]), 64'(node_id), index);
    check_field("DST_CTX", 64'(beat[CW_HDR_DST_CTX_LSB+:8]), 64'(c.entry[CW_CQ_DST_CTX_LSB+:8]),
                index);
    check_field("SRC_CTX", 64'(beat[CW_HDR_SRC_CTX_LSB+:8]), 64'(source_ctx), index);
    check_field("INC", 64'(beat[CW_HDR_INC_LSB+:8]), 64'(ctx_incarnation[source_ctx*8+:8]), index);
    check_field("MGMT", 64'(beat[CW_HDR_MGMT_BIT]), 64'(c.entry[CW_CQ_MGMT_BIT] && !is_send),
                index);
    check_field("PRIV", 64'(beat[CW_HDR_PRIV_BIT]), 64'(ctx_priv[source_ctx] && !is_send), index);
    check_field("IRQ", 64'(beat[CW_HDR_IRQ_BIT]), 64'(c.entry[CW_CQ_IRQ_BIT]), index);
    check_field("BYPASS", 64'(beat[CW_HDR_BYPASS_BIT]), 64'(c.entry[CW_CQ_BYPASS_BIT] && !is_send),
                index);
    check_field("NTF_EN", 64'(beat[CW_HDR_NTF_EN_LSB+:3]), 64'(c.entry[CW_CQ_NTF_EN_LSB+:3]),
                index);
    check_field("CMD", 64'(beat[CW_HDR_CMD_LSB+:3]), 64'(c.entry[CW_CQ_CMD_LSB+:3]), index);
    check_field("LEN", 64'(beat[CW_HDR_LEN_LSB+:13]), 64'(c.length), index);
    check_field("DST_ADDR", 64'(beat[CW_HDR_DST_ADDR_LSB+:48]), 64'(c.destination), index);
    check_field("SRC_ADDR", 64'(beat[CW_HDR_SRC_ADDR_LSB+:48]), 64'(c.source), index);
    check_field("OFS", 64'(beat[CW_HDR_OFS_LSB+:12]), 64'(0), index);
    check_field("ERR", 64'(beat[CW_HDR_ERR_LSB+:4]), 64'(0), index);
    check_field("RSVD", 64'(beat[255:CW_HDR_USED_W] != 0), 64'(0), index);
  endfunction

  // Match a header to the oldest tag taken and check the tag's descriptor
  function automatic void check_take(input logic [255:0] beat, input int index);
    command_t c;
    take_t t;
    c = commands[index];
    if (tag_model.takes.size() == 0) begin
      report_error($sformatf("command %0d header sent without a tag taken", index));
      return;
    end
    t = tag_model.takes.pop_front();
    commands[index].tag = t.tag;
    check_field("TAG", 64'(beat[CW_HDR_TAG_LSB+:8]), 64'(t.tag), index);
    check_field("GEN", 64'(beat[CW_HDR_GEN_LSB+:8]), 64'(t.generation), index);
    check_field("take ctx", 64'(t.ctx), 64'(c.entry[CW_CQ_SRC_CTX_LSB+:8]), index);
    check_field("take cmd", 64'(t.cmd), 64'(c.entry[CW_CQ_CMD_LSB+:3]), index);
    check_field("take node", 64'(t.node), 64'(c.entry[CW_CQ_DST_NODE_LSB+:12]), index);
    check_field("take peer ctx", 64'(t.peer_ctx), 64'(c.entry[CW_CQ_DST_CTX_LSB+:8]), index);
    check_field("take addr", 64'(t.address), 64'(c.destination), index);
    check_field("take len", 64'(t.length), 64'(c.length), index);
    check_field("take irq", 64'(t.irq), 64'(c.entry[CW_CQ_IRQ_BIT]), index);
    check_field("take msg", t.message, (c.kind == KIND_SEND) ? c.message[63:0] : 64'(0), index);
    check_field("take ntf_en", 64'(t.ntf_en), 64'(c.entry[CW_CQ_NTF_EN_LSB+:3]), index);
  endfunction

  // Return whether a header beat belongs to a command
  function automatic bit header_matches(input logic [255:0] beat, input int index);
    command_t c;
    c = commands[index];
    if (beat[CW_HDR_TYPE_LSB+:4] != packet_type(index)) return 0;
    if (c.kind == KIND_MARK) return 0;
    if (c.kind == KIND_NTF) return 1;
    if (c.kind == KIND_SEND)
      return beat[CW_HDR_DST_NODE_LSB+:12] == c.entry[CW_CQ_DST_NODE_LSB+:12] &&
          beat[CW_HDR_DST_CTX_LSB+:8] == c.entry[CW_CQ_DST_CTX_LSB+:8] &&
          beat[CW_HDR_SRC_CTX_LSB+:8] == c.entry[CW_CQ_SRC_CTX_LSB+:8];
    if (c.kind == KIND_IMM || c.kind == KIND_AMO)
      return beat[CW_HDR_DST_ADDR_LSB+:48] == c.destination;
    return beat[CW_HDR_SRC_ADDR_LSB+:48] == c.source;
  endfunction

  // Find the command that a new packet must belong to
  function automatic int packet_owner(input logic [255:0] beat);
    void'(all_resolved());
    for (int i = oldest_open; i < commands.size(); i++) begin
      if (commands[i].status != OPEN || commands[i].expected inside {EXPECT_ERROR, EXPECT_MARKER})
        continue;
      if (header_matches(beat, i)) return i;

      // A put whose later burst failed may have been reported instead of sent
      if (commands[i].expected == EXPECT_EITHER) begin
        commands[i].status = MUST_REPORT;
        continue;
      end

      // Name a failing or later command that the packet belongs to
      for (int j = oldest_open; j < commands.size() && j < i + 256; j++)
      if (j != i && commands[j].status == OPEN && header_matches(beat, j)) begin
        if (commands[j].expected == EXPECT_ERROR)
          report_error(
              $sformatf(
              "command %0d sent a packet, expected origin error code %0d", j, commands[j].error_code
              ));
        else report_error($sformatf("command %0d sent a packet ahead of command %0d", j, i));
        return j;
      end
      return i;
    end
    return -1;
  endfunction

  // Compare one payload beat, or report poison sent as data
  function automatic void check_payload(input logic [255:0] beat, input int index, input int k);
    command_t c;
    logic [47:0] base;
    int mismatches;
    c = commands[index];
    base = {c.destination[47:5], 5'd0} + 48'(32 * k);
    mismatches = 0;
    for (int j = 0; j < 32; j++) begin
      logic [47:0] address;
      logic [47:0] source;
      address = base + 48'(j);
      if (address < c.destination || address >= c.destination + 48'(c.length)) continue;
      source = c.physical + (address - c.destination);
      if (c.bad_chunks[5'(source[47:8]-c.physical[47:8])]) begin
        report_error($sformatf(
                     "command %0d payload beat %0d carries failed read data without abort", index, k
                     ));
        return;
      end
      if (beat[8*j+:8] !== memory_byte(source)) mismatches++;
    end
    if (mismatches > 0)
      report_error($sformatf(
                   "command %0d payload beat %0d: %0d bytes differ (src 0x%012h dst 0x%012h len %0d)",
                   index,
                   k,
                   mismatches,
                   c.source,
                   c.destination,
                   c.length
                   ));
  endfunction

  // Compare a whole flit once its second beat shows whether it aborts
  function automatic void check_flit(input logic [255:0] first, input logic [255:0] second,
                                     input int flit, input bit abort);
    command_t c;
    c = commands[current];
    if (abort) return;
    if (c.kind == KIND_SEND) begin
      check_send_flit(first, second, flit);
      return;
    end
    if (flit == 0) begin
      if (second[127:0] !== c.entry[127:0])
        report_error($sformatf(
                     "command %0d command data beat 0x%032h, expected 0x%032h",
                     current,
                     second[127:0],
                     c.entry[127:0]
                     ));
      return;
    end
    if (2 * flit - 2 < c.beats - 2) check_payload(first, current, 2 * flit - 2);
    if (2 * flit - 1 < payload_beats(c.destination, c.length))
      check_payload(second, current, 2 * flit - 1);
  endfunction

  // Packet monitor
  always @(posedge clk) begin
    if (!rst_n) begin
      if (current >= 0 && commands[current].status == SENDING) commands[current].status = LOST;
      current = -1;
      for (int i = oldest_open; i < lost_limit && i < commands.size(); i++)
      if (commands[i].status inside {OPEN, SENDING, MUST_REPORT}) commands[i].status = LOST;
    end else if (m_pkt_valid && m_pkt_ready) begin
      last_progress = cycle;
      if (first_beat_cycle < 0) first_beat_cycle = cycle;
      last_beat_cycle = cycle;
      if (m_pkt_head) begin
        current = packet_owner(m_pkt_data);
        beat_index = 0;
        if (current < 0) report_error("packet with no command left to send");
        else begin
          check_header(m_pkt_data, current);
          check_take(m_pkt_data, current);
          commands[current].status = SENDING;
        end
      end
      if (current >= 0) begin
        if (beat_index[0] == 1'b0) held_beat = m_pkt_data;
        else check_flit(held_beat, m_pkt_data, beat_index / 2, m_pkt_abort);
        beat_index++;
        if (beat_index > commands[current].beats)
          report_error($sformatf(
                       "command %0d packet longer than %0d beats", current, commands[current].beats
                       ));
        if (m_pkt_tail) begin
          command_t c;
          c = commands[current];
          if (!tag_sent_valid || tag_sent_tag !== c.tag)
            report_error($sformatf(
                         "command %0d tail beat with tag sent %0b tag %0d, expected tag %0d",
                         current,
                         tag_sent_valid,
                         tag_sent_tag,
                         c.tag
                         ));
          if (c.kind == KIND_GET) gets_sent++;
          if (c.kind == KIND_AMO) atomics_sent++;
          if (c.kind == KIND_SEND && !m_pkt_abort) sends_sent++;
          if (m_pkt_abort) begin
            aborts_seen++;
            if (c.expected != EXPECT_EITHER)
              report_error($sformatf("command %0d packet aborted without a failed read", current));
          end else begin
            if (c.expected != EXPECT_PACKET)
              report_error($sformatf("command %0d packet completed although a read failed", current
                           ));
            if (beat_index != c.beats)
              report_error(
                  $sformatf(
                  "command %0d packet of %0d beats, expected %0d", current, beat_index, c.beats));
            if (c.kind == KIND_PUT) payload_bytes += longint'(c.length);
          end
          commands[current].status = SENT;
          packets_done++;
          current = -1;
        end
      end
    end
  end

  // Return whether an origin error matches a command
  function automatic bit error_matches(input int index);
    command_t c;
    logic [3:0] code;
    c = commands[index];
    code = (c.expected == EXPECT_EITHER) ? CW_ERR_READ : c.error_code;
    return err_code == code && err_ctx == c.entry[CW_CQ_SRC_CTX_LSB+:8]
        && err_node == c.entry[CW_CQ_DST_NODE_LSB+:12] && err_cmd == c.entry[CW_CQ_CMD_LSB+:3]
        && err_addr == ((c.expected == EXPECT_EITHER) ? c.source : c.error_address);
  endfunction

  // Origin error monitor
  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      int found;
      int first_candidate;
      last_progress = cycle;
      errors_reported++;
      found = -1;
      first_candidate = -1;
      void'(all_resolved());
      for (int i = oldest_open; i < commands.size() && found < 0; i++) begin
        if (!(commands[i].status inside {OPEN, MUST_REPORT})) continue;
        if (commands[i].expected inside {EXPECT_PACKET, EXPECT_MARKER}) continue;
        if (first_candidate < 0) first_candidate = i;
        if (error_matches(i)) found = i;
      end
      if (found >= 0) commands[found].status = REPORTED;
      else if (first_candidate >= 0)
        report_error($sformatf(
                     "origin error code %0d ctx %0d node %0d cmd %0d addr 0x%012h matches no command, oldest candidate %0d expects code %0d addr 0x%012h",
                     err_code,
                     err_ctx,
                     err_node,
                     err_cmd,
                     err_addr,
                     first_candidate,
                     (commands[first_candidate].expected == EXPECT_EITHER) ? CW_ERR_READ :
                     commands[first_candidate].error_code,
                     commands[first_candidate].destination
                     ));
      else
        report_error(
            $sformatf(
            "origin error code %0d addr 0x%012h with no failing command", err_code, err_addr));
    end
  end

  // Return whether a command still owes a notification
  function automatic bit ntf_owed(input int index);
    command_t c;
    c = commands[index];
    if (c.ntf_done || c.status == LOST) return 0;
    if (c.ntf == NTF_ERR || c.ntf == NTF_REQ) return 1;
    return c.ntf == NTF_MAYBE && c.status != SENT;
  endfunction

  // Notification monitor, requests leave in command order
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = ntf_oldest; i < lost_limit && i < commands.size(); i++) commands[i].ntf_done = 1;
    end else if (ntf_valid && ntf_ready) begin
      int found;
      last_progress = cycle;
      notifications++;
      found = -1;
      while (ntf_oldest < commands.size() && !ntf_owed(
          ntf_oldest
      ) && commands[ntf_oldest].status != OPEN)
      ntf_oldest++;
      if (ntf_entry[CW_NE_PHASE_BIT] !== 1'b0 || ntf_entry[126:110] !== '0)
        report_error($sformatf("notification with phase or reserved bits set: 0x%032h", ntf_entry));
      for (int i = ntf_oldest; i < commands.size() && found < 0; i++) begin
        command_t c;
        c = commands[i];
        if (!ntf_owed(i)) continue;
        if (c.ntf == NTF_MAYBE) begin
          if (ntf_entry === c.ntf_read_error && ntf_ctx === c.ntf_ctx && ntf_irq === c.ntf_irq)
            found = i;
          continue;
        end
        if (ntf_entry !== c.ntf_entry || ntf_ctx !== c.ntf_ctx || ntf_irq !== c.ntf_irq) begin
          report_error($sformatf(
                       "notification ctx %0d irq %0b entry 0x%032h, command %0d expects ctx %0d irq %0b entry 0x%032h",
                       ntf_ctx,
                       ntf_irq,
                       ntf_entry,
                       i,
                       c.ntf_ctx,
                       c.ntf_irq,
                       c.ntf_entry
                       ));
          found = -2;
          break;
        end
        found = i;
        if (c.ntf == NTF_REQ && c.kind != KIND_PUT && c.status != SENT)
          report_error($sformatf("command %0d requester notification before its tail left", i));
      end
      if (found >= 0) commands[found].ntf_done = 1;
      else if (found == -1)
        report_error($sformatf(
                     "notification ctx %0d entry 0x%032h owed by no command", ntf_ctx, ntf_entry));
    end
  end

  // Marker monitor
  always @(posedge clk) begin
    if (rst_n && td_marker_done) begin
      int index;
      last_progress = cycle;
      index = -1;
      for (int i = oldest_open; i < commands.size(); i++)
      if (commands[i].kind == KIND_MARK && commands[i].status == OPEN) begin
        index = i;
        break;
      end
      if (index < 0) report_error("marker done with no marker queued");
      else begin
        for (int i = oldest_open; i < index; i++) begin
          if (!(commands[i].status inside {SENT, REPORTED, LOST}))
            report_error($sformatf("marker %0d done before command %0d ended", index, i));
          else if (ntf_owed(i))
            report_error($sformatf(
                         "marker %0d done before command %0d's notification was taken", index, i));
        end
        commands[index].status = SENT;
        markers_done++;
      end
    end
  end

  // Read request monitor
  always @(posedge clk) begin
    if (rst_n && m_rd_valid && m_rd_ready) begin
      longint unsigned page;
      last_progress = cycle;
      page = longint'(m_rd_addr[47:12]);
      if (!source_page_owner.exists(page))
        report_error($sformatf("read of 0x%012h outside every command's source", m_rd_addr));
      else begin
        command_t c;
        logic [47:0] first;
        logic [47:0] last;
        c = commands[source_page_owner[page]];
        first = {m_rd_addr[47:5], 5'd0};
        last = first + 48'(32 * int'(m_rd_len));
        if (c.expected == EXPECT_ERROR && c.error_code != CW_ERR_READ)
          report_error($sformatf(
                       "read of 0x%012h for command %0d that fails its origin checks",
                       m_rd_addr,
                       source_page_owner[page]
                       ));
        else if (c.status == LOST)
          report_error(
              $sformatf(
              "read of 0x%012h for command %0d lost in reset", m_rd_addr, source_page_owner[page]));
        else if (last + 48'd32 <= c.physical || first >= c.physical + 48'(c.length))
          report_error($sformatf(
                       "read of 0x%012h len %0d misses the source of command %0d",
                       m_rd_addr,
                       m_rd_len,
                       source_page_owner[page]
                       ));
        if (m_rd_addr[47:12] !== c.physical[47:12])
          report_error($sformatf(
                       "read of 0x%012h for command %0d, its source page is at 0x%012h",
                       m_rd_addr,
                       source_page_owner[page],
                       c.physical
                       ));
        if (first < {c.physical[47:5], 5'd0})
          extra_read_beats += longint'(43'(c.physical[47:5] - first[47:5]));
      end
    end
    if (rst_n && s_rd_valid) last_progress = cycle;
    if (rst_n && s_cmd_valid && s_cmd_ready) last_progress = cycle;
  end

  // Watchdog
  always @(posedge clk) begin
    if (rst_n && !all_resolved() && cycle - last_progress > WatchdogCycles) begin
      report_error($sformatf(
                   "watchdog time-out: no transfer for %0d cycles, %0d of %0d commands resolved",
                   WatchdogCycles,
                   oldest_open,
                   commands.size()
                   ));
      finish_test();
    end
  end

  // Set the traffic knobs
  task automatic configure(input int sink_ready, input int read_ready, input int latency,
                           input int jitter, input int read_gap, input bit interleave,
                           input int command_gap);
    packet_sink.ready_percent = sink_ready;
    read_model.ready_percent = read_ready;
    read_model.latency = latency;
    read_model.jitter = jitter;
    read_model.gap_percent = read_gap;
    read_model.interleave = interleave;
    command_driver.gap_percent = command_gap;
  endtask

  task automatic configure_random();
    configure(chance(20) ? 100 : random_range(30, 100), chance(30) ? 100 : random_range(20, 100),
              random_range(1, 120), chance(50) ? 0 : random_range(1, 150), chance(40
              ) ? 0 : random_range(1, 40), chance(70), chance(30) ? 0 : random_range(1, 80));
    configure_tags(chance(60) ? 100 : random_range(20, 100), chance(80) ? 256 : random_range(1, 8),
                   random_range(1, 10), random_range(10, 300));
    $display(
        "[%0t] knobs: sink ready %0d%%, read ready %0d%%, latency %0d+%0d, R gaps %0d%%, interleave %0d, command gaps %0d%%",
        $time, packet_sink.ready_percent, read_model.ready_percent, read_model.latency,
        read_model.jitter, read_model.gap_percent, read_model.interleave,
        command_driver.gap_percent);
    $display(
        "[%0t] tags: offered %0d%% of cycles, pool %0d, released %0d to %0d cycles after sending",
        $time, tag_model.avail_percent, tag_model.pool, tag_model.release_min,
        tag_model.release_max);
  endtask

  // Set the translation knobs
  task automatic configure_translation(input int translate, input int fault, input int ready,
                                       input int latency_min, input int latency_max);
    translate_percent = translate;
    fault_percent = fault;
    tlb_model.ready_percent = ready;
    tlb_model.latency_min = latency_min;
    tlb_model.latency_max = latency_max;
    $display(
        "[%0t] translation: %0d%% of puts, %0d%% faults, lookup ready %0d%%, latency %0d to %0d",
        $time, translate, fault, ready, latency_min, latency_max);
  endtask

  // Set the tag source knobs
  task automatic configure_tags(input int avail, input int pool, input int release_min,
                                input int release_max);
    tag_model.avail_percent = avail;
    tag_model.pool = pool;
    tag_model.release_min = release_min;
    tag_model.release_max = release_max;
  endtask

  task automatic reset_engine(input int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    driver_rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    driver_rst_n <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Wait for every command to resolve and the read side to drain
  task automatic wait_done(input string label);
    longint start;
    int step;
    int next_report;
    start = cycle;
    step = (commands.size() + 3) / 4;
    next_report = oldest_open + step;
    while (!(all_resolved() && current < 0 && read_model.outstanding() == 0
             && command_driver.idle())) begin
      @(posedge clk);
      if (oldest_open >= next_report && oldest_open < commands.size()) begin
        $display("[%0t] %s: %0d of %0d commands done", $time, label, oldest_open, commands.size());
        next_report += step;
      end
    end
    repeat (50) @(posedge clk);
    $display("[%0t] %s: %0d commands done in %0d cycles", $time, label, commands.size(),
             cycle - start);
  endtask

  task automatic finish_test();
    if (tlb_model.expected.size() != 0)
      report_error($sformatf("%0d expected lookups never made", tlb_model.expected.size()));
    if (tlb_model.charged[0] != 0 || tlb_model.charged[1] != 0)
      report_error($sformatf(
                   "translations never released: %0d in epoch 0, %0d in epoch 1",
                   tlb_model.charged[0],
                   tlb_model.charged[1]
                   ));
    $display("lookups %0d, faults %0d, releases %0d", tlb_model.lookups, tlb_model.faults,
             tlb_model.releases);
    for (int i = 0; i < commands.size(); i++)
      if (ntf_owed(i)) begin
        report_error($sformatf("command %0d never raised its notification", i));
        break;
      end
    $display("notifications %0d, markers %0d", notifications, markers_done);
    if (tag_model.takes.size() != 0)
      report_error($sformatf("%0d tags taken without a header sent", tag_model.takes.size()));
    for (int i = 0; i < commands.size(); i++)
      if (commands[i].status == MUST_REPORT) begin
        report_error($sformatf("command %0d sent no packet and reported no read error", i));
        break;
      end
    $display(
        "packets %0d, origin errors %0d, aborted packets %0d, peak reads outstanding %0d, leading read beats outside the source %0d",
        packets_done, errors_reported, aborts_seen, read_model.peak_outstanding, extra_read_beats);
    $display(
        "gets %0d, atomics %0d, sends %0d, tags taken %0d, tags sent %0d, cycles without a tag offered %0d",
        gets_sent, atomics_sent, sends_sent, tag_model.taken, tag_model.sent_count, tag_model.wait_cycles);
    if (error_count == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, error_count);
      $fatal(1, "test failed");
    end
  endtask

  // Cases
  task automatic sweep_alignments(input int first_length, input int last_length);
    configure(100, 100, 8, 6, 5, 1, 0);
    for (int length = first_length; length <= last_length; length++) begin
      for (int a = 0; a < 32; a++)
      for (int b = 0; b < 32; b++)
      put(source_address(aligned_offset(a, length)), destination_address(aligned_offset(b, length)),
          length);
      if (length % 8 == 0) $display("[%0t] queued lengths up to %0d", $time, length);
    end
    wait_done(test_name);
  endtask

  task automatic case_align_long();
    configure(80, 90, 20, 40, 10, 1, 10);
    for (int length = 255; length <= 257; length++) begin
      for (int a = 0; a < 32; a++)
      for (int b = 0; b < 32; b++)
      put(source_address(aligned_offset(a, length)), destination_address(aligned_offset(b, length)),
          length);
      wait_done($sformatf("length %0d", length));
    end
  endtask

  // Lengths 4095 and 4096 cross the page unless the offsets are 0 or 1
  task automatic case_page_max();
    configure(90, 90, 30, 20, 5, 1, 0);
    for (int a = 0; a < 32; a++)
      for (int b = 0; b < 32; b++) begin
        put(source_address(a), destination_address(b), 4095);
        put(source_address(a), destination_address(b), 4096);
      end
    for (int a = 0; a < 2; a++)
      for (int b = 0; b < 2; b++) begin
        put(source_address(a), destination_address(b), 4095);
        put(source_address(0), destination_address(0), 4096);
      end
    wait_done(test_name);
  endtask

  // Ends exactly at the page end, and one byte past it
  task automatic case_page_end();
    configure(70, 80, 15, 30, 10, 1, 20);
    for (int i = 0; i < 600; i++) begin
      int length;
      int over;
      length = random_length();
      over   = (i % 5 == 4) ? 1 : 0;
      case (i % 3)
        0:
        put(source_address(4096 - length + over), destination_address(random_range(0, 4096 - length)
            ), length);
        1:
        put(source_address(random_range(0, 4096 - length)), destination_address(4096 - length + over
            ), length);
        default:
        put(source_address(4096 - length + over), destination_address(4096 - length + over),
            length);
      endcase
      if (i % 4 == 0) begin
        logic [47:0] destination;
        destination = destination_address(4088 + random_range(0, 7));
        immediate(destination, 8 - int'(destination[2:0]) + over);
      end
    end
    wait_done(test_name);
  endtask

  task automatic case_mixed_back_to_back();
    configure(100, 100, 12, 0, 0, 0, 0);
    for (int i = 0; i < 3000; i++) random_command(50, 0, 0);
    wait_done("unthrottled");
    configure(60, 70, 12, 30, 20, 1, 0);
    for (int i = 0; i < 3000; i++) random_command(50, 0, 0);
    wait_done("throttled");
  endtask

  task automatic case_random_long(input int count);
    configure_random();
    if (chance(70))
      configure_translation(random_range(10, 100), random_range(0, 20), random_range(30, 100), 2,
                            random_range(2, 120));
    get_atomic_percent = 15;
    for (int i = 0; i < count; i++) random_command(30, 4, 4);
    wait_done(test_name);
  endtask

  task automatic case_read_error(input bit first_burst);
    configure(80, 90, 25, 60, 10, 1, 10);
    for (int i = 0; i < 400; i++) begin
      int length;
      logic [47:0] source;
      length = random_range(first_burst ? 1 : 300, 4096);
      source = source_address(random_range(0, 4096 - length));
      if (i % 2 == 0) begin
        int chunks;
        int chosen;
        chunks = int'((source + 48'(length - 1)) >> 8) - int'(source >> 8) + 1;
        chosen = first_burst ? 0 : random_range(1, chunks - 1);
        if (!first_burst && chunks < 2) chosen = 0;
        if (chosen == 0)
          mark_bad(source + 48'(random_range(
                   0, 255 - int'(source[7:0]) < length - 1 ? 255 - int'(source[7:0]) : length - 1
                   )));
        else mark_bad({source[47:8] + 40'(chosen), 8'(random_range(0, 255))});
        if (chance(20)) mark_bad(source + 48'(random_range(0, length - 1)));
      end
      put(source, destination_address(random_range(0, 4096 - length)), length);
      if (chance(20)) immediate(destination_address(8 * random_range(0, 511)), 8);
    end
    wait_done(test_name);
  endtask

  // Hold the sink back so that the reorder buffer fills
  task automatic case_slow_sink();
    configure(8, 100, 5, 10, 0, 1, 0);
    for (int i = 0; i < 150; i++) random_command(15, 2, 3);
    wait_done("sink ready 8%");
    configure(100, 100, 5, 0, 0, 1, 0);
    for (int i = 0; i < 150; i++) random_command(15, 2, 3);
    repeat (300) @(posedge clk);
    configure(3, 100, 5, 0, 0, 1, 0);
    repeat (2000) @(posedge clk);
    configure(70, 100, 5, 0, 0, 1, 0);
    wait_done("sink stopped and restarted");
  endtask

  task automatic case_origin_errors();
    configure(80, 80, 10, 10, 10, 1, 20);
    for (int i = 0; i < 1500; i++) random_command(40, 50, 0);
    put(source_address(0), destination_address(0), 0);
    put(source_address(0), destination_address(0), 4097);
    put(source_address(0), destination_address(0), 8191);
    put(source_address(1), destination_address(0), 4096);
    put(source_address(0), destination_address(1), 4096);
    immediate(destination_address(0), 0);
    immediate(destination_address(0), 9);
    immediate(destination_address(0), 15);
    immediate(destination_address(7), 2);
    immediate(destination_address(1), 8);
    wait_done(test_name);
  endtask

  task automatic case_latency_77();
    configure(100, 100, 77, 0, 0, 0, 0);
    for (int i = 0; i < 800; i++) random_command(20, 0, 0);
    wait_done("fixed 77, in order");
    configure(85, 100, 77, 0, 0, 1, 5);
    for (int i = 0; i < 800; i++) random_command(20, 2, 2);
    wait_done("fixed 77, interleaved");
  endtask

  task automatic case_throughput_4k();
    real bytes_per_cycle;
    real limit;
    configure(100, 100, 77, 0, 0, 0, 0);
    for (int i = 0; i < 64; i++) put(source_address(0), destination_address(0), 4096);
    wait_done(test_name);
    limit = 0.9 * 32.0;
    bytes_per_cycle = real'(payload_bytes) / real'(last_beat_cycle - first_beat_cycle + 1);
    $display("4 KB put payload rate %.2f bytes per cycle (%.1f%% of 32), limit %.2f",
             bytes_per_cycle, 100.0 * bytes_per_cycle / 32.0, limit);
    if (bytes_per_cycle < limit)
      report_error($sformatf(
                   "4 KB put payload rate %.2f below %.2f bytes per cycle", bytes_per_cycle, limit
                   ));
  endtask

  task automatic case_immediate_rate();
    real rate;
    configure(100, 100, 10, 0, 0, 0, 0);
    for (int i = 0; i < 2000; i++) immediate(destination_address(8 * random_range(0, 511)), 8);
    wait_done(test_name);
    rate = real'(command_driver.accepted - 1) / real'(command_driver.last_accept_cycle -
                                                      command_driver.first_accept_cycle);
    $display(
        "immediate put rate %.3f commands per cycle (target 0.500), %.3f packet beats per cycle",
        rate, real'(2 * packets_done) / real'(last_beat_cycle - first_beat_cycle + 1));
  endtask

  // Reset in mid-traffic, then offer a command in the first cycle after reset
  task automatic case_reset_traffic();
    get_atomic_percent = 15;
    for (int round = 0; round < 4; round++) begin
      configure_random();
      configure_translation(chance(50) ? 0 : 60, 10, random_range(50, 100), 2,
                            random_range(2, 60));
      for (int i = 0; i < 200; i++) random_command(30, 3, 3);
      repeat (random_range(50, 3000)) @(posedge clk);
      $display("[%0t] reset %0d with %0d commands unresolved", $time, round,
               commands.size() - oldest_open);
      @(posedge clk);
      rst_n <= 1'b0;
      driver_rst_n <= 1'b0;
      lost_limit = commands.size();
      command_driver.flush();
      tlb_model.flush();
      repeat (random_range(2, 10)) @(posedge clk);
      for (int i = 0; i < 100; i++) random_command(30, 3, 3);
      driver_rst_n <= 1'b1;
      @(posedge clk);
      rst_n <= 1'b1;
      wait_done($sformatf("after reset %0d", round));
    end
  endtask

  // Gets and atomics among puts, with origin errors
  task automatic case_get_atomic();
    configure(80, 90, 20, 30, 10, 1, 10);
    configure_tags(90, 256, 1, 100);
    get_atomic_percent = 40;
    for (int i = 0; i < 3000; i++) random_command(30, 8, 3);
    wait_done(test_name);
    if (gets_sent == 0 || atomics_sent == 0)
      report_error($sformatf("only %0d gets and %0d atomics sent", gets_sent, atomics_sent));
  endtask

  // Each origin check of gets and atomics, next to commands that pass
  task automatic case_get_atomic_errors();
    configure(100, 100, 10, 0, 0, 0, 0);
    configure_tags(100, 256, 1, 20);
    get(destination_address(0), destination_address(0), 0);
    get(destination_address(0), destination_address(0), 4097);
    get(destination_address(0), destination_address(0), 8191);
    get(destination_address(0), destination_address(0), 4096);
    get(destination_address(1), destination_address(0), 4096);
    get(destination_address(0), destination_address(1), 4096);
    get(destination_address(4095), destination_address(4095), 2);
    get(destination_address(4095), destination_address(4094), 1);
    get(destination_address(4094), destination_address(4095), 2);
    get(destination_address(4095), destination_address(0), 1);
    for (int a = 0; a < 8; a++) begin
      atomic(CW_CMD_FADD, destination_address(8 * random_range(0, 511) + a));
      atomic(CW_CMD_SWAP, destination_address(8 * random_range(0, 511) + a));
      atomic(CW_CMD_CAS, destination_address(8 * random_range(0, 511) + a));
    end
    atomic(CW_CMD_FADD, destination_address(4088));
    atomic(CW_CMD_CAS, destination_address(4092));
    for (int length = 1; length <= 40; length++)
      get(destination_address(random_range(0, 4096 - length)), destination_address(
          random_range(0, 4096 - length)), length);
    wait_done(test_name);
    if (gets_sent == 0 || atomics_sent == 0)
      report_error($sformatf("only %0d gets and %0d atomics sent", gets_sent, atomics_sent));
  endtask

  // Offer few tags, rarely, so headers wait for them
  task automatic case_tag_starve();
    configure(90, 100, 15, 10, 5, 1, 0);
    configure_tags(30, 2, 20, 200);
    get_atomic_percent = 30;
    for (int i = 0; i < 400; i++) random_command(30, 5, 3);
    wait_done("two tags");
    configure_tags(5, 256, 1, 5);
    for (int i = 0; i < 200; i++) random_command(30, 5, 3);
    wait_done("tags offered in 5% of cycles");
    if (tag_model.wait_cycles == 0) report_error("the tag source never withheld a tag");
  endtask

  // Translated puts among bypassed ones, with faults and slow walks
  task automatic case_translate();
    configure(90, 90, 20, 30, 10, 1, 10);
    configure_translation(70, 15, 70, 2, 90);
    get_atomic_percent = 15;
    for (int i = 0; i < 2000; i++) random_command(25, 3, 3);
    wait_done("random walks");
    configure(100, 100, 77, 0, 0, 0, 0);
    configure_translation(100, 0, 100, 2, 2);
    get_atomic_percent = 0;
    for (int i = 0; i < 64; i++) put(source_address(0), destination_address(0), 4096);
    wait_done("every put translated, hits");
    configure_translation(100, 100, 100, 2, 40);
    for (int i = 0; i < 300; i++) random_command(20, 10, 0);
    wait_done("every lookup faults");
    if (tlb_model.lookups == 0 || tlb_model.faults == 0)
      report_error($sformatf("only %0d lookups and %0d faults", tlb_model.lookups, tlb_model.faults
                   ));
  endtask

  // Notification sink stalls, with requester enables and errors of every kind
  task automatic case_notify();
    configure(80, 90, 20, 30, 10, 1, 10);
    configure_translation(40, 20, 80, 2, 40);
    get_atomic_percent = 30;
    ntf_sink.ready_percent = 30;
    for (int i = 0; i < 1500; i++) random_command(30, 10, 5);
    wait_done("sink ready 30%");
    ntf_sink.ready_percent = 100;
    for (int i = 0; i < 200; i++) notification_put();
    wait_done("notification puts");
    ntf_sink.ready_percent = 5;
    for (int i = 0; i < 300; i++) random_command(30, 20, 5);
    wait_done("sink ready 5%");
    if (notifications == 0) report_error("no notification raised");
  endtask

  // Management accesses, good and bad, next to a put that may not carry the bit
  task automatic case_manage();
    configure(90, 100, 10, 0, 0, 0, 0);
    management_percent = 0;
    for (int i = 0; i < 200; i++) begin
      int offset;
      offset = 4 * random_range(0, 1000);
      case (i % 8)
        0: management(0, destination_address(offset), 4);
        1: management(1, destination_address(offset), 4);
        2: management(0, destination_address(offset + random_range(1, 3)), 4);
        3: management(1, destination_address(offset + random_range(1, 3)), 4);
        4: management(0, destination_address(offset), random_range(1, 8) == 4 ? 2 : 8);
        5: management(1, destination_address(offset), random_range(5, 300));
        6: management_put();
        default: random_command(30, 5, 0);
      endcase
    end
    wait_done(test_name);
  endtask

  // Commands of contexts in teardown end ABORTED, markers follow every command ahead
  task automatic case_teardown();
    configure(70, 90, 30, 20, 10, 1, 20);
    configure_translation(50, 10, 80, 2, 30);
    get_atomic_percent = 20;
    ntf_sink.ready_percent = 60;
    ctx_pool = 8;
    for (int round = 0; round < 6; round++) begin
      logic [7:0] ctx;
      ctx = 8'(random_range(0, 7));
      wait_done($sformatf("before teardown %0d", round));
      ctx_teardown = '0;
      ctx_teardown[ctx] = 1'b1;
      if (chance(50)) ctx_teardown[8'(random_range(0, 7))] = 1'b1;
      for (int i = 0; i < 150; i++) random_command(30, 5, 3);
      marker(ctx);
      for (int i = 0; i < 50; i++) random_command(30, 5, 3);
      marker(ctx);
      marker(ctx);
      wait_done($sformatf("teardown %0d of ctx %0d", round, ctx));
    end
    if (markers_done != 18) report_error($sformatf("%0d markers done, expected 18", markers_done));
    ctx_teardown = '0;
    ctx_pool = 0;
  endtask

  `include "cw_req_send_cases.svh"

  // Test sequence
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    memory_salt = {$urandom, $urandom};
    node_id = 12'($urandom);
    ctx_priv = {8{$urandom}};
    for (int i = 0; i < 64; i++) ctx_incarnation[32*i+:32] = $urandom;
    $display("[%0t] test %s, seed %0d, node %0d", $time, test_name, seed, node_id);

    reset_engine(8);
    last_progress = cycle;

    case (test_name)
      "align_short_a": sweep_alignments(1, 32);
      "align_short_b": sweep_alignments(33, 64);
      "align_long": case_align_long();
      "page_max": case_page_max();
      "page_end": case_page_end();
      "mixed_back_to_back": case_mixed_back_to_back();
      "random_long": case_random_long(3000);
      "read_error_first": case_read_error(1);
      "read_error_later": case_read_error(0);
      "origin_errors": case_origin_errors();
      "slow_sink": case_slow_sink();
      "latency_77": case_latency_77();
      "throughput_4k": case_throughput_4k();
      "immediate_rate": case_immediate_rate();
      "reset_traffic": case_reset_traffic();
      "get_atomic": case_get_atomic();
      "get_atomic_errors": case_get_atomic_errors();
      "tag_starve": case_tag_starve();
      "translate": case_translate();
      "notify": case_notify();
      "manage": case_manage();
      "teardown": case_teardown();
      "send_alone": case_send_alone();
      "send_rate": case_send_rate();
      "send_mixed": case_send_mixed();
      "send_teardown": case_send_teardown();
      "send_tag_teardown": case_send_tag_teardown();
      default: report_error($sformatf("unknown test %s", test_name));
    endcase

    finish_test();
  end

endmodule
