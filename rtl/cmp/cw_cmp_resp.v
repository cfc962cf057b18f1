// Completer response lane

module cw_cmp_resp (
    clk,
    rst_n,
    ctx_enable,
    ctx_incarnation,
    mon_rsp_valid,
    mon_rsp_head,
    mon_rsp_tail,
    mon_rsp_abort,
    s_rsp_valid,
    s_rsp_ready,
    s_rsp_data,
    s_rsp_head,
    s_rsp_tail,
    s_rsp_abort,
    m_clm_valid,
    m_clm_kind,
    m_clm_tag,
    m_clm_gen,
    m_clm_err,
    m_clm_value,
    m_clm_ofs,
    s_clm_res_valid,
    s_clm_res_ok,
    s_clm_res_addr,
    s_clm_res_ctx,
    s_clm_res_bypass,
    m_rlk_valid,
    m_rlk_ready,
    m_rlk_page,
    m_rlk_ctx,
    m_rlk_read,
    m_rlk_write,
    s_rres_valid,
    s_rres_ready,
    s_rres_frame,
    s_rres_fault,
    s_rres_epoch,
    m_rrel_valid,
    m_rrel_epoch,
    m_wdone_valid,
    m_wdone_tag,
    m_wdone_gen,
    m_wdone_bytes,
    m_wdone_err,
    m_rw_awvalid,
    m_rw_awready,
    m_rw_awaddr,
    m_rw_awlen,
    m_rw_awid,
    m_rw_wvalid,
    m_rw_wready,
    m_rw_wdata,
    m_rw_wstrb,
    m_rw_wlast,
    s_rw_bvalid,
    s_rw_bid,
    s_rw_bresp,
    ack_rx,
    stale_drop,
    late_drop,
    nack_rx_valid,
    nack_rx_code,
    nack_rx_ctx,
    nack_rx_node,
    nack_rx_cmd,
    nack_rx_addr
);

  `include "cw_rma_defs.vh"

  localparam integer SEQ_W = 5;
  localparam integer CHUNK_LSB = $clog2(CW_CHUNK_BYTES);
  localparam integer JOB_LIMIT = 4;
  localparam integer JOB_COUNT_W = $clog2(JOB_LIMIT + 1);
  localparam integer RELEASE_COUNT_W = 8;
  localparam integer INGRESS_HEADS = CW_INGRESS_RSP_FLITS + 2;
  localparam integer RECORD_WINDOW = (1 << SEQ_W) - INGRESS_HEADS;

  input wire clk;
  input wire rst_n;

  // Context state
  input wire [CW_NUM_CTX-1:0] ctx_enable;
  input wire [CW_NUM_CTX*CW_INC_W-1:0] ctx_incarnation;

  // Response VC ingress monitor
  input wire mon_rsp_valid;
  input wire mon_rsp_head;
  input wire mon_rsp_tail;
  input wire mon_rsp_abort;

  // Response lane input
  input wire s_rsp_valid;
  output wire s_rsp_ready;
  input wire [CW_BEAT_W-1:0] s_rsp_data;
  input wire s_rsp_head;
  input wire s_rsp_tail;
  input wire s_rsp_abort;

  // Tag claims
  output wire m_clm_valid;
  output wire [CW_CLM_KIND_W-1:0] m_clm_kind;
  output wire [CW_TAG_W-1:0] m_clm_tag;
  output wire [CW_GEN_W-1:0] m_clm_gen;
  output wire [CW_ERR_W-1:0] m_clm_err;
  output wire [CW_WORD_W-1:0] m_clm_value;
  output wire [CW_OFS_W-1:0] m_clm_ofs;
  input wire s_clm_res_valid;
  input wire s_clm_res_ok;
  input wire [CW_ADDR_W-1:0] s_clm_res_addr;
  input wire [CW_CTX_W-1:0] s_clm_res_ctx;
  input wire s_clm_res_bypass;

  // Destination translation
  output wire m_rlk_valid;
  input wire m_rlk_ready;
  output wire [CW_PAGE_NUM_W-1:0] m_rlk_page;
  output wire [CW_CTX_W-1:0] m_rlk_ctx;
  output wire m_rlk_read;
  output wire m_rlk_write;
  input wire s_rres_valid;
  output wire s_rres_ready;
  input wire [CW_FRAME_W-1:0] s_rres_frame;
  input wire s_rres_fault;
  input wire s_rres_epoch;
  output wire m_rrel_valid;
  output wire m_rrel_epoch;

  // Write completions
  output wire m_wdone_valid;
  output wire [CW_TAG_W-1:0] m_wdone_tag;
  output wire [CW_GEN_W-1:0] m_wdone_gen;
  output wire [CW_LEN_W-1:0] m_wdone_bytes;
  output wire [CW_ERR_W-1:0] m_wdone_err;

  // Get data writes
  output wire m_rw_awvalid;
  input wire m_rw_awready;
  output wire [CW_ADDR_W-1:0] m_rw_awaddr;
  output wire [CW_AXI_LEN_W-1:0] m_rw_awlen;
  output wire [CW_WR_SUB_ID_W-1:0] m_rw_awid;
  output wire m_rw_wvalid;
  input wire m_rw_wready;
  output wire [CW_BEAT_W-1:0] m_rw_wdata;
  output wire [CW_STRB_W-1:0] m_rw_wstrb;
  output wire m_rw_wlast;
  input wire s_rw_bvalid;
  input wire [CW_WR_SUB_ID_W-1:0] s_rw_bid;
  input wire [CW_AXI_RESP_W-1:0] s_rw_bresp;

  // Events
  output wire ack_rx;
  output wire stale_drop;
  output wire late_drop;
  output wire nack_rx_valid;
  output wire [CW_ERR_W-1:0] nack_rx_code;
  output wire [CW_CTX_W-1:0] nack_rx_ctx;
  output wire [CW_NODE_W-1:0] nack_rx_node;
  output wire [CW_CMD_W-1:0] nack_rx_cmd;
  output wire [CW_ADDR_W-1:0] nack_rx_addr;

  // Take beats while there is room
  reg run_reg;
  reg [JOB_COUNT_W-1:0] jobs_reg;
  reg window_open_reg;
  wire beat_room;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
    end
  end

  assign s_rsp_ready = rst_n && run_reg && beat_room && (jobs_reg != JOB_LIMIT[JOB_COUNT_W-1:0]) &&
      window_open_reg;

  wire beat = s_rsp_valid && s_rsp_ready;
  wire beat_end = s_rsp_tail || s_rsp_abort;

  // Follow packet framing
  reg open_reg;
  reg body_reg;
  reg pass_reg;
  reg [SEQ_W-1:0] seq_reg;
  reg [SEQ_W-1:0] cur_seq_reg;

  wire head_beat = beat && s_rsp_head;
  wire second_beat = beat && !s_rsp_head && open_reg && !body_reg;
  wire payload_beat = beat && !s_rsp_head && open_reg && body_reg;

  // Keep the open header
  reg [CW_PKT_TYPE_W-1:0] type_reg;
  reg [CW_CTX_W-1:0] ctx_reg;
  reg [CW_INC_W-1:0] inc_reg;
  reg [CW_NODE_W-1:0] node_reg;
  reg [CW_CMD_W-1:0] cmd_reg;
  reg [CW_ADDR_W-1:0] addr_reg;
  reg [CW_LEN_W-1:0] len_reg;
  reg [CW_TAG_W-1:0] tag_reg;
  reg [CW_GEN_W-1:0] gen_reg;
  reg [CW_OFS_W-1:0] ofs_reg;
  reg [CW_ERR_W-1:0] err_reg;

  always @(posedge clk) begin
    if (head_beat) begin
      type_reg <= s_rsp_data[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W];
      ctx_reg  <= s_rsp_data[CW_HDR_DST_CTX_LSB+:CW_CTX_W];
      inc_reg  <= s_rsp_data[CW_HDR_INC_LSB+:CW_INC_W];
      node_reg <= s_rsp_data[CW_HDR_SRC_NODE_LSB+:CW_NODE_W];
      cmd_reg  <= s_rsp_data[CW_HDR_CMD_LSB+:CW_CMD_W];
      addr_reg <= s_rsp_data[CW_HDR_DST_ADDR_LSB+:CW_ADDR_W];
      len_reg  <= s_rsp_data[CW_HDR_LEN_LSB+:CW_LEN_W];
      tag_reg  <= s_rsp_data[CW_HDR_TAG_LSB+:CW_TAG_W];
      gen_reg  <= s_rsp_data[CW_HDR_GEN_LSB+:CW_GEN_W];
      ofs_reg  <= s_rsp_data[CW_HDR_OFS_LSB+:CW_OFS_W];
      err_reg  <= s_rsp_data[CW_HDR_ERR_LSB+:CW_ERR_W];
    end
  end

  // Check origin context and incarnation
  wire is_get_rsp = (type_reg == CW_PKT_GET_RSP);
  wire is_amo_rsp = (type_reg == CW_PKT_AMO_RSP);
  wire is_nack = (type_reg == CW_PKT_NACK);
  wire is_ack = (type_reg == CW_PKT_ACK);
  wire is_reply = is_get_rsp || is_amo_rsp || is_nack || is_ack;
  wire current = ctx_enable[ctx_reg] && (ctx_incarnation[ctx_reg*CW_INC_W+:CW_INC_W] == inc_reg);
  wire header_whole = second_beat && !s_rsp_abort && is_reply;
  wire claim = header_whole && current;
  wire stale = header_whole && !current;
  wire chunk_claim = claim && is_get_rsp;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
      body_reg <= 1'b0;
      pass_reg <= 1'b0;
      seq_reg <= {SEQ_W{1'b0}};
      cur_seq_reg <= {SEQ_W{1'b0}};
    end else if (head_beat) begin
      open_reg <= !beat_end;
      body_reg <= 1'b0;
      pass_reg <= 1'b0;
      seq_reg <= seq_reg + 1'b1;
      cur_seq_reg <= seq_reg;
    end else if (second_beat) begin
      open_reg <= !beat_end;
      body_reg <= 1'b1;
      pass_reg <= chunk_claim;
    end else if (payload_beat && beat_end) begin
      open_reg <= 1'b0;
    end
  end

  // Pass payload beats of claimed chunks
  // A head inside such a packet ends it with an empty entry, so the write engine finds the
  // end of every packet it was given.
  wire beat_valid = (payload_beat || (head_beat && open_reg)) && pass_reg;
  wire beat_mark = head_beat || beat_end;

  // Count chunks awaiting a decision
  wire job_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      jobs_reg <= {JOB_COUNT_W{1'b0}};
    end else begin
      jobs_reg <= jobs_reg + {{(JOB_COUNT_W - 1) {1'b0}}, chunk_claim} -
          {{(JOB_COUNT_W - 1) {1'b0}}, job_done};
    end
  end

  // Hold the ingress behind an undecided chunk
  // Every head in the ingress buffer's RAM holds a flit credit, and its 3-beat output stage can
  // hold two more heads whose credits are already back. The monitor therefore runs at most
  // INGRESS_HEADS heads ahead of the lane. The lane is held once it is RECORD_WINDOW - 1 heads
  // past the oldest undecided chunk, so the monitor never reuses that chunk's record. The gate
  // is registered and one head short of the limit, for the head taken meanwhile.
  wire oldest_valid;
  wire [SEQ_W-1:0] oldest_seq;
  wire [SEQ_W-1:0] window_used = seq_reg - oldest_seq;

  // The FIFO's ready and level are unused because jobs_reg already limits the claims.
  /* verilator lint_off UNUSEDSIGNAL */
  wire oldest_room;
  wire [$clog2(JOB_LIMIT+1)-1:0] oldest_level;
  /* verilator lint_on UNUSEDSIGNAL */

  cw_fifo #(
      .WIDTH(SEQ_W),
      .DEPTH(JOB_LIMIT)
  ) u_oldest_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(chunk_claim),
      .s_ready(oldest_room),
      .s_data (cur_seq_reg),
      .m_valid(oldest_valid),
      .m_ready(job_done),
      .m_data (oldest_seq),
      .count  (oldest_level)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      window_open_reg <= 1'b0;
    end else begin
      window_open_reg <= !oldest_valid || (window_used < RECORD_WINDOW[SEQ_W-1:0] - 1'b1);
    end
  end

  // Claim the tag
  reg clm_valid_reg;
  reg [CW_CLM_KIND_W-1:0] clm_kind_reg;
  reg [CW_TAG_W-1:0] clm_tag_reg;
  reg [CW_GEN_W-1:0] clm_gen_reg;
  reg [CW_ERR_W-1:0] clm_err_reg;
  reg [CW_WORD_W-1:0] clm_value_reg;
  reg [CW_OFS_W-1:0] clm_ofs_reg;
  reg [SEQ_W-1:0] clm_seq_reg;
  reg clm_drain_reg;
  reg [CW_LEN_W-1:0] clm_len_reg;
  reg [CW_CTX_W-1:0] clm_ctx_reg;
  reg [CW_NODE_W-1:0] clm_node_reg;
  reg [CW_CMD_W-1:0] clm_cmd_reg;
  reg [CW_ADDR_W-1:0] clm_addr_reg;

  reg [CW_CLM_KIND_W-1:0] claim_kind;

  always @(*) begin
    if (is_get_rsp) begin
      claim_kind = CW_CLM_CHUNK;
    end else if (is_amo_rsp) begin
      claim_kind = CW_CLM_AMO;
    end else if (is_nack) begin
      claim_kind = CW_CLM_NACK;
    end else begin
      claim_kind = CW_CLM_ACK;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      clm_valid_reg <= 1'b0;
    end else begin
      clm_valid_reg <= claim;
    end
  end

  always @(posedge clk) begin
    if (claim) begin
      clm_kind_reg <= claim_kind;
      clm_tag_reg <= tag_reg;
      clm_gen_reg <= gen_reg;
      clm_err_reg <= is_nack ? err_reg : CW_ERR_NONE;
      clm_value_reg <= is_amo_rsp ? s_rsp_data[CW_HDR1_OLD_VALUE_LSB+:CW_WORD_W] : {CW_WORD_W{1'b0}};
      clm_ofs_reg <= ofs_reg;
      clm_seq_reg <= cur_seq_reg;
      clm_drain_reg <= !s_rsp_tail;
      clm_len_reg <= len_reg;
      clm_ctx_reg <= ctx_reg;
      clm_node_reg <= node_reg;
      clm_cmd_reg <= cmd_reg;
      clm_addr_reg <= addr_reg;
    end
  end

  assign m_clm_valid = clm_valid_reg && rst_n;
  assign m_clm_kind  = clm_kind_reg;
  assign m_clm_tag   = clm_tag_reg;
  assign m_clm_gen   = clm_gen_reg;
  assign m_clm_err   = clm_err_reg;
  assign m_clm_value = clm_value_reg;
  assign m_clm_ofs   = clm_ofs_reg;

  // Hold the claim until its result
  // One stage covers the two cycles because claims come at most every other cycle.
  reg wait_first_reg;
  reg wait_second_reg;
  reg [CW_CLM_KIND_W-1:0] wait_kind_reg;
  reg [CW_TAG_W-1:0] wait_tag_reg;
  reg [CW_GEN_W-1:0] wait_gen_reg;
  reg [CW_ERR_W-1:0] wait_err_reg;
  reg [SEQ_W-1:0] wait_seq_reg;
  reg wait_drain_reg;
  reg [CW_LEN_W-1:0] wait_len_reg;
  reg [CW_CTX_W-1:0] wait_ctx_reg;
  reg [CW_NODE_W-1:0] wait_node_reg;
  reg [CW_CMD_W-1:0] wait_cmd_reg;
  reg [CW_ADDR_W-1:0] wait_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_first_reg  <= 1'b0;
      wait_second_reg <= 1'b0;
    end else begin
      wait_first_reg  <= clm_valid_reg;
      wait_second_reg <= wait_first_reg;
    end
  end

  always @(posedge clk) begin
    if (clm_valid_reg) begin
      wait_kind_reg  <= clm_kind_reg;
      wait_tag_reg   <= clm_tag_reg;
      wait_gen_reg   <= clm_gen_reg;
      wait_err_reg   <= clm_err_reg;
      wait_seq_reg   <= clm_seq_reg;
      wait_drain_reg <= clm_drain_reg;
      wait_len_reg   <= clm_len_reg;
      wait_ctx_reg   <= clm_ctx_reg;
      wait_node_reg  <= clm_node_reg;
      wait_cmd_reg   <= clm_cmd_reg;
      wait_addr_reg  <= clm_addr_reg;
    end
  end

  // Act on the result
  wire accepted = wait_second_reg && s_clm_res_valid && s_clm_res_ok;
  wire refused = wait_second_reg && !(s_clm_res_valid && s_clm_res_ok);
  wire wait_chunk = (wait_kind_reg == CW_CLM_CHUNK);
  wire job_valid = wait_second_reg && wait_chunk;

  reg ack_reg;
  reg nack_reg;
  reg stale_reg;
  reg late_reg;
  reg [CW_ERR_W-1:0] nack_code_reg;
  reg [CW_CTX_W-1:0] nack_ctx_reg;
  reg [CW_NODE_W-1:0] nack_node_reg;
  reg [CW_CMD_W-1:0] nack_cmd_reg;
  reg [CW_ADDR_W-1:0] nack_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg   <= 1'b0;
      nack_reg  <= 1'b0;
      stale_reg <= 1'b0;
      late_reg  <= 1'b0;
    end else begin
      ack_reg   <= accepted && (wait_kind_reg == CW_CLM_ACK);
      nack_reg  <= accepted && (wait_kind_reg == CW_CLM_NACK);
      stale_reg <= stale;
      late_reg  <= refused;
    end
  end

  always @(posedge clk) begin
    if (accepted && (wait_kind_reg == CW_CLM_NACK)) begin
      nack_code_reg <= wait_err_reg;
      nack_ctx_reg  <= wait_ctx_reg;
      nack_node_reg <= wait_node_reg;
      nack_cmd_reg  <= wait_cmd_reg;
      nack_addr_reg <= wait_addr_reg;
    end
  end

  assign ack_rx = ack_reg;
  assign stale_drop = stale_reg;
  assign late_drop = late_reg;
  assign nack_rx_valid = nack_reg;
  assign nack_rx_code = nack_code_reg;
  assign nack_rx_ctx = nack_ctx_reg;
  assign nack_rx_node = nack_node_reg;
  assign nack_rx_cmd = nack_cmd_reg;
  assign nack_rx_addr = nack_addr_reg;

  // Look up chunk destinations
  localparam integer LOOKUP_W = CW_PAGE_NUM_W + CW_CTX_W;

  wire job_xlat = accepted && wait_chunk && !s_clm_res_bypass;
  wire lookup_valid;
  wire [LOOKUP_W-1:0] lookup_out;

  // The lookup FIFO level is unused because at most JOB_LIMIT chunks wait for a decision.
  /* verilator lint_off UNUSEDSIGNAL */
  wire lookup_room;
  wire [$clog2(JOB_LIMIT+1)-1:0] lookup_level;
  /* verilator lint_on UNUSEDSIGNAL */

  cw_fifo #(
      .WIDTH(LOOKUP_W),
      .DEPTH(JOB_LIMIT)
  ) u_lookup_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(job_xlat),
      .s_ready(lookup_room),
      .s_data ({s_clm_res_addr[CW_ADDR_W-1:CW_PAGE_W], s_clm_res_ctx}),
      .m_valid(lookup_valid),
      .m_ready(m_rlk_ready),
      .m_data (lookup_out),
      .count  (lookup_level)
  );

  assign m_rlk_valid = lookup_valid && rst_n;
  assign m_rlk_page  = lookup_out[CW_CTX_W+:CW_PAGE_NUM_W];
  assign m_rlk_ctx   = lookup_out[CW_CTX_W-1:0];
  assign m_rlk_read  = 1'b0;
  assign m_rlk_write = 1'b1;

  // Release translations one per cycle
  wire rel_now_valid;
  wire rel_now_epoch;
  wire rel_b_valid;
  wire rel_b_epoch;

  // Pending counts are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RELEASE_COUNT_W-1:0] rel_pending0;
  wire [RELEASE_COUNT_W-1:0] rel_pending1;
  /* verilator lint_on UNUSEDSIGNAL */

  cw_cmp_release u_release (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (rel_now_valid),
      .first_epoch (rel_now_epoch),
      .second_valid(rel_b_valid),
      .second_epoch(rel_b_epoch),
      .m_rel_valid (m_rrel_valid),
      .m_rel_epoch (m_rrel_epoch),
      .pending0    (rel_pending0),
      .pending1    (rel_pending1)
  );

  // Write chunks
  cw_cmp_rwrite #(
      .SEQ_W(SEQ_W)
  ) u_rwrite (
      .clk          (clk),
      .rst_n        (rst_n),
      .mon_rsp_valid(mon_rsp_valid),
      .mon_rsp_head (mon_rsp_head),
      .mon_rsp_tail (mon_rsp_tail),
      .mon_rsp_abort(mon_rsp_abort),
      .beat_valid   (beat_valid),
      .beat_room    (beat_room),
      .beat_data    (s_rsp_data),
      .beat_end     (beat_mark),
      .beat_phantom (head_beat),
      .job_valid    (job_valid),
      .job_ok       (accepted),
      .job_seq      (wait_seq_reg),
      .job_drain    (wait_drain_reg),
      .job_tag      (wait_tag_reg),
      .job_gen      (wait_gen_reg),
      .job_len      (wait_len_reg),
      .job_dst_low  (wait_addr_reg[CHUNK_LSB-1:0]),
      .job_addr     (s_clm_res_addr),
      .job_xlat     (job_xlat),
      .job_done     (job_done),
      .s_rres_valid (s_rres_valid),
      .s_rres_ready (s_rres_ready),
      .s_rres_frame (s_rres_frame),
      .s_rres_fault (s_rres_fault),
      .s_rres_epoch (s_rres_epoch),
      .rel_now_valid(rel_now_valid),
      .rel_now_epoch(rel_now_epoch),
      .rel_b_valid  (rel_b_valid),
      .rel_b_epoch  (rel_b_epoch),
      .m_rw_awvalid (m_rw_awvalid),
      .m_rw_awready (m_rw_awready),
      .m_rw_awaddr  (m_rw_awaddr),
      .m_rw_awlen   (m_rw_awlen),
      .m_rw_awid    (m_rw_awid),
      .m_rw_wvalid  (m_rw_wvalid),
      .m_rw_wready  (m_rw_wready),
      .m_rw_wdata   (m_rw_wdata),
      .m_rw_wstrb   (m_rw_wstrb),
      .m_rw_wlast   (m_rw_wlast),
      .s_rw_bvalid  (s_rw_bvalid),
      .s_rw_bid     (s_rw_bid),
      .s_rw_bresp   (s_rw_bresp),
      .m_wdone_valid(m_wdone_valid),
      .m_wdone_tag  (m_wdone_tag),
      .m_wdone_gen  (m_wdone_gen),
      .m_wdone_bytes(m_wdone_bytes),
      .m_wdone_err  (m_wdone_err)
  );

endmodule
