// Responder atomic engine

module cw_rsp_amo (
    clk,
    rst_n,
    node_id,
    s_amo_valid,
    s_amo_ready,
    s_amo_hdr,
    s_amo_data,
    s_amo_paddr,
    s_amo_xlat,
    s_amo_xepoch,
    s_amo_inb,
    m_rd_valid,
    m_rd_ready,
    m_rd_addr,
    m_rd_entry,
    s_rd_valid,
    s_rd_entry,
    s_rd_data,
    s_rd_resp,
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
    m_pkt_valid,
    m_pkt_ready,
    m_pkt_data,
    m_pkt_head,
    m_pkt_tail,
    m_rec_ntf,
    m_rec_ctx,
    m_rec_irq,
    m_rec_entry,
    m_rec_inb,
    rel_count,
    cw_awvalid,
    cw_awaddr,
    cw_awlen,
    cw_awslot,
    cw_awblock,
    cw_awfire,
    cw_bvalid,
    cw_bid
);

  `include "cw_rma_defs.vh"

  localparam integer WORD_W = CW_ADDR_W - CW_HAZ_WORD_LSB;
  localparam integer BEAT_LSB = $clog2(CW_STRB_W);
  localparam integer HALF_BIT = CW_HAZ_WORD_LSB - 1;
  localparam integer HALF_W = CW_WORD_W / 2;
  localparam integer HALF_BYTES = HALF_W / 8;
  localparam integer LANE_W = BEAT_LSB - CW_HAZ_WORD_LSB;
  localparam integer LANES = CW_BEAT_W / CW_WORD_W;
  localparam integer HALF_ADDR_W = CW_ADDR_W - HALF_BIT;
  localparam integer DESC_W = CW_HDR_USED_W;
  localparam integer WRITE_QUEUE_W = CW_HAZ_INDEX_W + HALF_ADDR_W + 1 + CW_WORD_W;
  localparam integer SUB_PAD_W = CW_WR_SUB_ID_W - CW_HAZ_INDEX_W;
  localparam integer NE_RSVD_LSB = CW_NE_LEN_LSB + CW_LEN_W;
  localparam integer NE_RSVD_W = CW_NE_PHASE_BIT - NE_RSVD_LSB;
  localparam integer WORD_BYTES = CW_WORD_W / 8;
  localparam [CW_LEN_W-1:0] LEN_WORD = WORD_BYTES[CW_LEN_W-1:0];
  localparam [CW_LEN_W-1:0] LEN_HALF = HALF_BYTES[CW_LEN_W-1:0];
  localparam integer REMOVES_MAX = 2;
  localparam integer RELEASE_COUNT_W = $clog2(REMOVES_MAX + 1);

  // Entry states
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_READ = 3'd1;
  localparam [STATE_W-1:0] ST_RDATA = 3'd2;
  localparam [STATE_W-1:0] ST_BRESP = 3'd3;
  localparam [STATE_W-1:0] ST_REPLY = 3'd4;
  localparam [STATE_W-1:0] ST_SEND = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire [CW_NODE_W-1:0] node_id;

  // Atomic requests
  // Only the echoed fields and the operands are used because the responder has checked the rest.
  input wire s_amo_valid;
  output wire s_amo_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CW_BEAT_W-1:0] s_amo_hdr;
  input wire [CW_BEAT_W-1:0] s_amo_data;
  /* verilator lint_on UNUSEDSIGNAL */
  // Translated target and epochs
  input wire [CW_ADDR_W-1:0] s_amo_paddr;
  input wire s_amo_xlat;
  input wire s_amo_xepoch;
  input wire s_amo_inb;

  // One-beat reads
  output wire m_rd_valid;
  input wire m_rd_ready;
  output wire [CW_ADDR_W-1:0] m_rd_addr;
  output wire [CW_HAZ_INDEX_W-1:0] m_rd_entry;
  input wire s_rd_valid;
  input wire [CW_HAZ_INDEX_W-1:0] s_rd_entry;
  input wire [CW_BEAT_W-1:0] s_rd_data;
  input wire [CW_AXI_RESP_W-1:0] s_rd_resp;

  // Single-beat writes (sub-ID is the entry)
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
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CW_WR_SUB_ID_W-1:0] s_wr_bid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CW_AXI_RESP_W-1:0] s_wr_bresp;

  // Atomic responses and NACKs
  output wire m_pkt_valid;
  input wire m_pkt_ready;
  output wire [CW_BEAT_W-1:0] m_pkt_data;
  output wire m_pkt_head;
  output wire m_pkt_tail;

  // Operation record
  output wire m_rec_ntf;
  output wire [CW_CTX_W-1:0] m_rec_ctx;
  output wire m_rec_irq;
  output wire [CW_NE_W-1:0] m_rec_entry;
  output wire m_rec_inb;

  // Releases per epoch
  output wire [2*RELEASE_COUNT_W-1:0] rel_count;

  // Completer write gate
  input wire [CW_RSP_CMP_CLIENTS-1:0] cw_awvalid;
  input wire [CW_RSP_CMP_CLIENTS*CW_ADDR_W-1:0] cw_awaddr;
  input wire [CW_RSP_CMP_CLIENTS*CW_AXI_LEN_W-1:0] cw_awlen;
  input wire [CW_WR_SUB_ID_W-1:0] cw_awslot;
  output wire [CW_RSP_CMP_CLIENTS-1:0] cw_awblock;
  input wire [CW_RSP_CMP_CLIENTS-1:0] cw_awfire;
  input wire [CW_RSP_CMP_CLIENTS-1:0] cw_bvalid;
  input wire [CW_WR_SUB_ID_W-1:0] cw_bid;

  // Per-entry state
  reg  [              STATE_W-1:0] state_reg      [0:CW_HAZ_ENTRIES-1];
  reg  [             CW_CMD_W-1:0] cmd_reg        [0:CW_HAZ_ENTRIES-1];
  reg  [       CW_HAZ_ENTRIES-1:0] half_reg;
  reg  [             CW_ERR_W-1:0] err_reg        [0:CW_HAZ_ENTRIES-1];
  reg  [       CW_HAZ_ENTRIES-1:0] xlat_reg;
  reg  [       CW_HAZ_ENTRIES-1:0] xepoch_reg;
  reg  [       CW_HAZ_ENTRIES-1:0] inb_reg;

  wire [CW_HAZ_ENTRIES*WORD_W-1:0] entry_word;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       CW_HAZ_ENTRIES-1:0] entry_live;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       CW_HAZ_ENTRIES-1:0] entry_wait;

  // Input register
  reg                              in_valid_reg;
  reg  [               DESC_W-1:0] in_desc_reg;
  reg  [            CW_WORD_W-1:0] in_operand_reg;
  reg  [            CW_ADDR_W-1:0] in_paddr_reg;
  reg                              in_xlat_reg;
  reg                              in_xepoch_reg;
  reg                              in_inb_reg;
  wire                             lookup_hit;
  wire                             insert;

  // Build the reply header template
  reg  [               DESC_W-1:0] template;

  always @* begin
    template = {DESC_W{1'b0}};
    template[CW_HDR_DST_NODE_LSB+:CW_NODE_W] = s_amo_hdr[CW_HDR_SRC_NODE_LSB+:CW_NODE_W];
    template[CW_HDR_DST_CTX_LSB+:CW_CTX_W] = s_amo_hdr[CW_HDR_SRC_CTX_LSB+:CW_CTX_W];
    template[CW_HDR_SRC_CTX_LSB+:CW_CTX_W] = s_amo_hdr[CW_HDR_DST_CTX_LSB+:CW_CTX_W];
    template[CW_HDR_INC_LSB+:CW_INC_W] = s_amo_hdr[CW_HDR_INC_LSB+:CW_INC_W];
    template[CW_HDR_IRQ_BIT] = s_amo_hdr[CW_HDR_IRQ_BIT];
    template[CW_HDR_NTF_EN_LSB+:CW_NTF_EN_W] = s_amo_hdr[CW_HDR_NTF_EN_LSB+:CW_NTF_EN_W];
    template[CW_HDR_CMD_LSB+:CW_CMD_W] = s_amo_hdr[CW_HDR_CMD_LSB+:CW_CMD_W];
    template[CW_HDR_LEN_LSB+:CW_LEN_W] = s_amo_hdr[CW_HDR_LEN_LSB+:CW_LEN_W];
    template[CW_HDR_DST_ADDR_LSB+:CW_ADDR_W] = s_amo_hdr[CW_HDR_DST_ADDR_LSB+:CW_ADDR_W];
    template[CW_HDR_SRC_ADDR_LSB+:CW_ADDR_W] = s_amo_hdr[CW_HDR_SRC_ADDR_LSB+:CW_ADDR_W];
    template[CW_HDR_TAG_LSB+:CW_TAG_W] = s_amo_hdr[CW_HDR_TAG_LSB+:CW_TAG_W];
    template[CW_HDR_GEN_LSB+:CW_GEN_W] = s_amo_hdr[CW_HDR_GEN_LSB+:CW_GEN_W];
  end

  // Wait for a free word and entry
  assign s_amo_ready = rst_n && (!in_valid_reg || insert);

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else if (s_amo_ready) begin
      in_valid_reg <= s_amo_valid;
    end
  end

  always @(posedge clk) begin
    if (s_amo_valid && s_amo_ready) begin
      in_desc_reg    <= template;
      in_operand_reg <= s_amo_data[CW_HDR1_CMD_DATA_LSB+:CW_WORD_W];
      in_paddr_reg   <= s_amo_paddr;
      in_xlat_reg    <= s_amo_xlat;
      in_xepoch_reg  <= s_amo_xepoch;
      in_inb_reg     <= s_amo_inb;
    end
  end

  wire    [     CW_ADDR_W-1:0] in_addr = in_paddr_reg;
  wire    [        WORD_W-1:0] in_word = in_addr[CW_HAZ_WORD_LSB+:WORD_W];
  wire    [      CW_CMD_W-1:0] in_cmd = in_desc_reg[CW_HDR_CMD_LSB+:CW_CMD_W];

  // Pick the lowest idle entry
  reg     [CW_HAZ_ENTRIES-1:0] idle;
  reg     [CW_HAZ_INDEX_W-1:0] free_entry;
  reg                          free_any;

  integer                      idle_index;
  always @* begin
    free_entry = {CW_HAZ_INDEX_W{1'b0}};
    free_any   = 1'b0;
    for (idle_index = CW_HAZ_ENTRIES - 1; idle_index >= 0; idle_index = idle_index - 1) begin
      idle[idle_index] = (state_reg[idle_index] == ST_IDLE);
      if (idle[idle_index]) begin
        free_entry = idle_index[CW_HAZ_INDEX_W-1:0];
        free_any   = 1'b1;
      end
    end
  end

  assign insert = in_valid_reg && !lookup_hit && free_any;

  // Hazard table and gate
  wire [CW_HAZ_ENTRIES-1:0] remove;

  cw_rsp_haz u_haz (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_word (in_word),
      .lookup_hit  (lookup_hit),
      .insert_valid(insert),
      .insert_entry(free_entry),
      .remove      (remove),
      .entry_word  (entry_word),
      .entry_live  (entry_live),
      .entry_wait  (entry_wait),
      .cw_awvalid  (cw_awvalid),
      .cw_awaddr   (cw_awaddr),
      .cw_awlen    (cw_awlen),
      .cw_awslot   (cw_awslot),
      .cw_awblock  (cw_awblock),
      .cw_awfire   (cw_awfire),
      .cw_bvalid   (cw_bvalid),
      .cw_bid      (cw_bid)
  );

  // Reply headers and operands
  wire                      reply_pick;
  wire [CW_HAZ_INDEX_W-1:0] reply_entry;
  wire [        DESC_W-1:0] desc_data;
  wire [     CW_WORD_W-1:0] operand_data;
  wire [     CW_WORD_W-1:0] old_data;
  reg                       calc_valid_reg;
  reg  [CW_HAZ_INDEX_W-1:0] calc_entry_reg;
  reg  [     CW_WORD_W-1:0] calc_word_reg;
  reg                       calc_err_reg;
  reg  [     CW_WORD_W-1:0] calc_old;

  cw_ram_1r1w #(
      .DEPTH(CW_HAZ_ENTRIES),
      .WIDTH(DESC_W)
  ) u_desc_ram (
      .clk    (clk),
      .wr_en  (insert),
      .wr_addr(free_entry),
      .wr_data(in_desc_reg),
      .rd_en  (reply_pick),
      .rd_addr(reply_entry),
      .rd_data(desc_data)
  );

  cw_ram_1r1w #(
      .DEPTH(CW_HAZ_ENTRIES),
      .WIDTH(CW_WORD_W)
  ) u_operand_ram (
      .clk    (clk),
      .wr_en  (insert),
      .wr_addr(free_entry),
      .wr_data(in_operand_reg),
      .rd_en  (s_rd_valid),
      .rd_addr(s_rd_entry),
      .rd_data(operand_data)
  );

  cw_ram_1r1w #(
      .DEPTH(CW_HAZ_ENTRIES),
      .WIDTH(CW_WORD_W)
  ) u_old_ram (
      .clk    (clk),
      .wr_en  (calc_valid_reg),
      .wr_addr(calc_entry_reg),
      .wr_data(calc_old),
      .rd_en  (reply_pick),
      .rd_addr(reply_entry),
      .rd_data(old_data)
  );

  // Issue reads
  reg     [CW_HAZ_ENTRIES-1:0] read_request;
  wire    [CW_HAZ_ENTRIES-1:0] read_grant;
  reg                          rd_valid_reg;
  reg     [     CW_ADDR_W-1:0] rd_addr_reg;
  reg     [CW_HAZ_INDEX_W-1:0] rd_entry_reg;
  wire                         rd_load;
  reg     [     CW_ADDR_W-1:0] grant_addr;
  reg     [CW_HAZ_INDEX_W-1:0] grant_entry;

  integer                      read_index;
  always @* begin
    for (read_index = 0; read_index < CW_HAZ_ENTRIES; read_index = read_index + 1) begin
      read_request[read_index] = (state_reg[read_index] == ST_READ) && !entry_wait[read_index];
    end
  end

  cw_rr_arb #(
      .N(CW_HAZ_ENTRIES)
  ) u_read_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (read_request),
      .advance(rd_load),
      .grant  (read_grant)
  );

  assign rd_load = (read_grant != {CW_HAZ_ENTRIES{1'b0}}) && (!rd_valid_reg || m_rd_ready);

  integer grant_index;
  always @* begin
    grant_addr  = {CW_ADDR_W{1'b0}};
    grant_entry = {CW_HAZ_INDEX_W{1'b0}};
    for (grant_index = 0; grant_index < CW_HAZ_ENTRIES; grant_index = grant_index + 1) begin
      if (read_grant[grant_index]) begin
        grant_addr = grant_addr |
            {entry_word[grant_index*WORD_W+LANE_W+:WORD_W-LANE_W], {BEAT_LSB{1'b0}}};
        grant_entry = grant_entry | grant_index[CW_HAZ_INDEX_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
    end else if (rd_load) begin
      rd_valid_reg <= 1'b1;
    end else if (m_rd_ready) begin
      rd_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rd_load) begin
      rd_addr_reg  <= grant_addr;
      rd_entry_reg <= grant_entry;
    end
  end

  assign m_rd_valid = rd_valid_reg;
  assign m_rd_addr  = rd_addr_reg;
  assign m_rd_entry = rd_entry_reg;

  // Extract the read word
  wire [LANE_W-1:0] rd_lane = entry_word[s_rd_entry*WORD_W+:LANE_W];
  reg [CW_WORD_W-1:0] rd_value;

  integer lane_index;
  always @* begin
    rd_value = {CW_WORD_W{1'b0}};
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      if (rd_lane == lane_index[LANE_W-1:0]) begin
        rd_value = s_rd_data[lane_index*CW_WORD_W+:CW_WORD_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      calc_valid_reg <= 1'b0;
    end else begin
      calc_valid_reg <= s_rd_valid;
    end
  end

  always @(posedge clk) begin
    if (s_rd_valid) begin
      calc_entry_reg <= s_rd_entry;
      calc_word_reg  <= rd_value;
      calc_err_reg   <= (s_rd_resp != CW_AXI_RESP_OKAY);
    end
  end

  // Compute the new value
  wire [CW_CMD_W-1:0] calc_cmd = cmd_reg[calc_entry_reg];
  wire calc_half = half_reg[calc_entry_reg];
  wire [  HALF_W-1:0] calc_old_half = calc_half ? calc_word_reg[HALF_W+:HALF_W] :
      calc_word_reg[0+:HALF_W];
  wire [HALF_W-1:0] calc_compare = operand_data[CW_CD_AMO_COMPARE_LSB+:HALF_W];
  wire [HALF_W-1:0] calc_swap = operand_data[CW_CD_AMO_SWAP_LSB+:HALF_W];
  wire calc_cas = (calc_cmd != CW_CMD_FADD) && (calc_cmd != CW_CMD_SWAP);
  wire calc_write = !calc_err_reg && (!calc_cas || (calc_old_half == calc_compare));
  reg [CW_WORD_W-1:0] calc_new;

  always @* begin
    if (calc_cmd == CW_CMD_FADD) begin
      calc_new = calc_word_reg + operand_data;
    end else if (calc_cmd == CW_CMD_SWAP) begin
      calc_new = operand_data;
    end else begin
      calc_new = {calc_swap, calc_swap};
    end
    calc_old = calc_cas ? {{HALF_W{1'b0}}, calc_old_half} : calc_word_reg;
  end

  wire [  HALF_ADDR_W-1:0] calc_addr = {entry_word[calc_entry_reg*WORD_W+:WORD_W], calc_half};

  // Queue the writes
  wire                     write_queue_push = calc_valid_reg && calc_write;
  // The queue cannot fill because it holds at most one write per entry.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     write_queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     write_queue_valid;
  wire                     write_queue_pop;
  wire [WRITE_QUEUE_W-1:0] write_queue_data;

  /* verilator lint_off PINCONNECTEMPTY */
  cw_fifo #(
      .WIDTH(WRITE_QUEUE_W),
      .DEPTH(CW_HAZ_ENTRIES)
  ) u_write_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(write_queue_push),
      .s_ready(write_queue_ready),
      .s_data ({calc_entry_reg, calc_addr, calc_cas, calc_new}),
      .m_valid(write_queue_valid),
      .m_ready(write_queue_pop),
      .m_data (write_queue_data),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [CW_HAZ_INDEX_W-1:0] write_queue_entry =
      write_queue_data[CW_WORD_W+1+HALF_ADDR_W+:CW_HAZ_INDEX_W];
  wire [HALF_ADDR_W-1:0] write_queue_addr = write_queue_data[CW_WORD_W+1+:HALF_ADDR_W];
  wire write_queue_cas = write_queue_data[CW_WORD_W];
  wire [CW_WORD_W-1:0] write_queue_value = write_queue_data[0+:CW_WORD_W];

  // Send AW and W
  reg aw_sent_reg;
  reg w_sent_reg;
  wire aw_done = aw_sent_reg || (m_wr_awvalid && m_wr_awready);
  wire w_done = w_sent_reg || (m_wr_wvalid && m_wr_wready);

  assign write_queue_pop = write_queue_valid && aw_done && w_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_sent_reg <= 1'b0;
      w_sent_reg  <= 1'b0;
    end else begin
      aw_sent_reg <= aw_done && !write_queue_pop;
      w_sent_reg  <= w_done && !write_queue_pop;
    end
  end

  // Strobe four or eight bytes
  reg     [CW_STRB_W-1:0] write_queue_strb;
  reg                     half_hit;
  reg                     word_hit;

  integer                 strobe_index;
  always @* begin
    for (strobe_index = 0; strobe_index < 2 * LANES; strobe_index = strobe_index + 1) begin
      half_hit = (write_queue_addr[0+:LANE_W+1] == strobe_index[LANE_W:0]);
      word_hit = (write_queue_addr[1+:LANE_W] == strobe_index[LANE_W:1]);
      write_queue_strb[strobe_index*HALF_BYTES+:HALF_BYTES] =
          {HALF_BYTES{write_queue_cas ? half_hit : word_hit}};
    end
  end

  assign m_wr_awvalid = write_queue_valid && !aw_sent_reg;
  assign m_wr_awaddr = {write_queue_addr[HALF_ADDR_W-1:BEAT_LSB-HALF_BIT], {BEAT_LSB{1'b0}}};
  assign m_wr_awlen = {CW_AXI_LEN_W{1'b0}};
  assign m_wr_awid = {{SUB_PAD_W{1'b0}}, write_queue_entry};
  assign m_wr_wvalid = write_queue_valid && !w_sent_reg;
  assign m_wr_wdata = {LANES{write_queue_value}};
  assign m_wr_wstrb = write_queue_strb;
  assign m_wr_wlast = 1'b1;

  // Leave the table
  // An entry leaves after its B, or at once when it writes nothing.
  wire    [CW_HAZ_INDEX_W-1:0] b_entry = s_wr_bid[CW_HAZ_INDEX_W-1:0];
  wire                         b_failed = (s_wr_bresp != CW_AXI_RESP_OKAY);
  reg     [CW_HAZ_ENTRIES-1:0] remove_mask;

  integer                      remove_index;
  always @* begin
    for (remove_index = 0; remove_index < CW_HAZ_ENTRIES; remove_index = remove_index + 1) begin
      remove_mask[remove_index] = (s_wr_bvalid && (b_entry == remove_index[CW_HAZ_INDEX_W-1:0])) ||
          (calc_valid_reg && !calc_write && (calc_entry_reg == remove_index[CW_HAZ_INDEX_W-1:0]));
    end
  end

  assign remove = remove_mask;

  // Release translations on leaving
  wire [CW_HAZ_ENTRIES-1:0] release_old = remove_mask & xlat_reg & ~xepoch_reg;
  wire [CW_HAZ_ENTRIES-1:0] release_new = remove_mask & xlat_reg & xepoch_reg;
  reg [RELEASE_COUNT_W-1:0] release_old_count;
  reg [RELEASE_COUNT_W-1:0] release_new_count;

  // At most two entries leave per cycle, one by a B and one by a read without a write.
  integer release_index;
  always @* begin
    release_old_count = {RELEASE_COUNT_W{1'b0}};
    release_new_count = {RELEASE_COUNT_W{1'b0}};
    for (release_index = 0; release_index < CW_HAZ_ENTRIES; release_index = release_index + 1) begin
      release_old_count = release_old_count +
          {{(RELEASE_COUNT_W - 1) {1'b0}}, release_old[release_index]};
      release_new_count = release_new_count +
          {{(RELEASE_COUNT_W - 1) {1'b0}}, release_new[release_index]};
    end
  end

  assign rel_count = {release_new_count, release_old_count};

  // Pick an entry to reply
  reg     [CW_HAZ_ENTRIES-1:0] reply_request;
  wire    [CW_HAZ_ENTRIES-1:0] reply_grant;
  reg                          pick_valid_reg;
  reg     [CW_HAZ_INDEX_W-1:0] pick_entry_reg;
  reg     [CW_HAZ_INDEX_W-1:0] reply_index;
  wire                         pick_load;

  integer                      reply_scan;
  always @* begin
    reply_index = {CW_HAZ_INDEX_W{1'b0}};
    for (reply_scan = 0; reply_scan < CW_HAZ_ENTRIES; reply_scan = reply_scan + 1) begin
      reply_request[reply_scan] = (state_reg[reply_scan] == ST_REPLY);
      if (reply_grant[reply_scan]) begin
        reply_index = reply_index | reply_scan[CW_HAZ_INDEX_W-1:0];
      end
    end
  end

  cw_rr_arb #(
      .N(CW_HAZ_ENTRIES)
  ) u_reply_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (reply_request),
      .advance(reply_pick),
      .grant  (reply_grant)
  );

  assign reply_pick  = (reply_grant != {CW_HAZ_ENTRIES{1'b0}}) && (!pick_valid_reg || pick_load);
  assign reply_entry = reply_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
    end else if (reply_pick) begin
      pick_valid_reg <= 1'b1;
    end else if (pick_load) begin
      pick_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (reply_pick) begin
      pick_entry_reg <= reply_index;
    end
  end

  // Update entry states
  integer state_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (state_index = 0; state_index < CW_HAZ_ENTRIES; state_index = state_index + 1) begin
        state_reg[state_index] <= ST_IDLE;
      end
    end else begin
      for (state_index = 0; state_index < CW_HAZ_ENTRIES; state_index = state_index + 1) begin
        if (insert && (free_entry == state_index[CW_HAZ_INDEX_W-1:0])) begin
          state_reg[state_index] <= ST_READ;
        end else if (rd_load && read_grant[state_index]) begin
          state_reg[state_index] <= ST_RDATA;
        end else if (calc_valid_reg && (calc_entry_reg == state_index[CW_HAZ_INDEX_W-1:0])) begin
          state_reg[state_index] <= calc_write ? ST_BRESP : ST_REPLY;
        end else if (s_wr_bvalid && (b_entry == state_index[CW_HAZ_INDEX_W-1:0])) begin
          state_reg[state_index] <= ST_REPLY;
        end else if (reply_pick && reply_grant[state_index]) begin
          state_reg[state_index] <= ST_SEND;
        end else if (pick_load && (pick_entry_reg == state_index[CW_HAZ_INDEX_W-1:0])) begin
          state_reg[state_index] <= ST_IDLE;
        end
      end
    end
  end

  integer field_index;
  always @(posedge clk) begin
    for (field_index = 0; field_index < CW_HAZ_ENTRIES; field_index = field_index + 1) begin
      if (insert && (free_entry == field_index[CW_HAZ_INDEX_W-1:0])) begin
        cmd_reg[field_index] <= in_cmd;
        half_reg[field_index] <= in_addr[HALF_BIT];
        err_reg[field_index] <= CW_ERR_NONE;
        xlat_reg[field_index] <= in_xlat_reg;
        xepoch_reg[field_index] <= in_xepoch_reg;
        inb_reg[field_index] <= in_inb_reg;
      end else if (calc_valid_reg && (calc_entry_reg == field_index[CW_HAZ_INDEX_W-1:0])) begin
        err_reg[field_index] <= calc_err_reg ? CW_ERR_READ : CW_ERR_NONE;
      end else if (s_wr_bvalid && (b_entry == field_index[CW_HAZ_INDEX_W-1:0])) begin
        err_reg[field_index] <= b_failed ? CW_ERR_WRITE : CW_ERR_NONE;
      end
    end
  end

  // Build the reply flit
  reg                  out_valid_reg;
  reg                  out_second_reg;
  reg  [CW_BEAT_W-1:0] out_header_reg;
  reg  [CW_WORD_W-1:0] out_value_reg;
  reg  [CW_BEAT_W-1:0] reply_header;
  reg                  out_ntf_reg;
  reg  [ CW_CTX_W-1:0] out_ctx_reg;
  reg                  out_irq_reg;
  reg  [  CW_NE_W-1:0] out_entry_reg;
  reg                  out_inb_reg;
  wire [  CW_NE_W-1:0] pick_entry;
  wire [ CW_CMD_W-1:0] pick_cmd = desc_data[CW_HDR_CMD_LSB+:CW_CMD_W];
  wire [ CW_LEN_W-1:0] pick_len = (pick_cmd == CW_CMD_CAS) ? LEN_HALF : LEN_WORD;

  wire                 head_sent = out_valid_reg && !out_second_reg && m_pkt_ready;
  wire                 tail_sent = out_valid_reg && out_second_reg && m_pkt_ready;
  wire [ CW_ERR_W-1:0] pick_err = err_reg[pick_entry_reg];
  wire                 pick_nack = (pick_err != CW_ERR_NONE);

  assign pick_load = pick_valid_reg && (!out_valid_reg || tail_sent);

  always @* begin
    reply_header = {{(CW_BEAT_W - DESC_W) {1'b0}}, desc_data};
    reply_header[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] = pick_nack ? CW_PKT_NACK : CW_PKT_AMO_RSP;
    reply_header[CW_HDR_SRC_NODE_LSB+:CW_NODE_W] = node_id;
    reply_header[CW_HDR_ERR_LSB+:CW_ERR_W] = pick_err;
    if (!pick_nack) begin
      reply_header[CW_HDR_SRC_ADDR_LSB+:CW_ADDR_W] = {CW_ADDR_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      out_second_reg <= 1'b0;
    end else begin
      if (pick_load) begin
        out_valid_reg  <= 1'b1;
        out_second_reg <= 1'b0;
      end else if (head_sent) begin
        out_second_reg <= 1'b1;
      end else if (tail_sent) begin
        out_valid_reg  <= 1'b0;
        out_second_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pick_load) begin
      out_header_reg <= reply_header;
      out_value_reg  <= pick_nack ? {CW_WORD_W{1'b0}} : old_data;
      out_ntf_reg    <= !pick_nack && desc_data[CW_HDR_NTF_EN_LSB+CW_NTF_EN_RSP];
      out_ctx_reg    <= desc_data[CW_HDR_SRC_CTX_LSB+:CW_CTX_W];
      out_irq_reg    <= desc_data[CW_HDR_IRQ_BIT];
      out_entry_reg  <= pick_entry;
      out_inb_reg    <= inb_reg[pick_entry_reg];
    end
  end

  // Responder notification (target address, origin as peer)
  assign pick_entry[CW_NE_DATA_LSB+:CW_WORD_W] = {
    {(CW_WORD_W - CW_ADDR_W) {1'b0}}, desc_data[CW_HDR_DST_ADDR_LSB+:CW_ADDR_W]
  };
  assign pick_entry[CW_NE_AUX_LSB+:CW_AUX_W] = {CW_AUX_W{1'b0}};
  assign pick_entry[CW_NE_PEER_NODE_LSB+:CW_NODE_W] = desc_data[CW_HDR_DST_NODE_LSB+:CW_NODE_W];
  assign pick_entry[CW_NE_PEER_CTX_LSB+:CW_CTX_W] = desc_data[CW_HDR_DST_CTX_LSB+:CW_CTX_W];
  assign pick_entry[CW_NE_CMD_LSB+:CW_CMD_W] = pick_cmd;
  assign pick_entry[CW_NE_KIND_LSB+:CW_NE_KIND_W] = CW_NE_KIND_RSP;
  assign pick_entry[CW_NE_LEN_LSB+:CW_LEN_W] = pick_len;
  assign pick_entry[NE_RSVD_LSB+:NE_RSVD_W] = {NE_RSVD_W{1'b0}};
  assign pick_entry[CW_NE_PHASE_BIT] = 1'b0;

  assign m_rec_ntf = out_ntf_reg;
  assign m_rec_ctx = out_ctx_reg;
  assign m_rec_irq = out_irq_reg;
  assign m_rec_entry = out_entry_reg;
  assign m_rec_inb = out_inb_reg;

  assign m_pkt_valid = out_valid_reg;
  assign m_pkt_head = !out_second_reg;
  assign m_pkt_tail = out_second_reg;
  assign m_pkt_data = out_second_reg ?
      {{(CW_BEAT_W - CW_WORD_W) {1'b0}}, out_value_reg} : out_header_reg;

endmodule
