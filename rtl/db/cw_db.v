// Doorbell decoder

module cw_db #(
    parameter integer DB_ID_W = 8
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
    global_enable,
    ctx_enable,
    ctx_priv,
    ctx_teardown,
    cmdq_space,
    cmdq_space_send,
    cmdq_reserve,
    cmdq_release,
    m_cmd_valid,
    m_cmd_data,
    td_mark_valid,
    td_mark_ready,
    td_mark_ctx,
    reject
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

  // Context flags
  input wire global_enable;
  input wire [CW_NUM_CTX-1:0] ctx_enable;
  input wire [CW_NUM_CTX-1:0] ctx_priv;
  input wire [CW_NUM_CTX-1:0] ctx_teardown;

  // Command queue reservation and push
  input wire cmdq_space;
  input wire cmdq_space_send;
  output wire [2:0] cmdq_reserve;
  output wire [2:0] cmdq_release;
  output wire m_cmd_valid;
  output wire [CW_CQ_W-1:0] m_cmd_data;

  // Teardown marker
  input wire td_mark_valid;
  output wire td_mark_ready;
  input wire [CW_CTX_W-1:0] td_mark_ctx;

  // Rejected doorbell, one pulse each
  output wire reject;

  localparam integer AW_DEPTH = 4;
  localparam integer B_DEPTH = 16;
  localparam integer AW_COUNT_W = $clog2(AW_DEPTH + 1);
  localparam integer B_COUNT_W = $clog2(B_DEPTH + 1);
  localparam integer CREDIT_W = $clog2(B_DEPTH + 1);
  localparam integer DATA_W = CW_CQ_NTF_EN_LSB;
  localparam integer REST_W = CW_SEND_W - DATA_W;
  localparam integer REST_LEFT_W = 2;

  // Address bits [42:6] map one to one onto the upper queue entry fields.
  localparam integer FIELD_W = CW_CQ_KIND_LSB - CW_CQ_NTF_EN_LSB;
  localparam integer FIELD_LSB = CW_DB_NTF_EN_LSB;
  localparam integer AW_ENTRY_W = DB_ID_W + CW_AXI_LEN_W + 1 + FIELD_W;
  localparam integer B_ENTRY_W = DB_ID_W + CW_AXI_RESP_W;

  // Field group positions
  localparam integer SRC_CTX_LSB = CW_DB_SRC_CTX_LSB - FIELD_LSB;
  localparam integer CMD_LSB = CW_DB_CMD_LSB - FIELD_LSB;
  localparam integer MGMT_BIT = CW_DB_MGMT_BIT - FIELD_LSB;
  localparam integer BYPASS_BIT = CW_DB_BYPASS_BIT - FIELD_LSB;

  localparam [CW_AXI_BURST_W-1:0] BURST_RSVD = 2'b11;
  localparam [CW_AXI_SIZE_W-1:0] SEND_AWSIZE = 3'd5;

  // Entries reserved at AW and for the rest of a send
  localparam integer REST_ENTRIES = CW_SEND_ENTRIES - 1;
  localparam [2:0] RESERVE_ONE = 3'd1;
  localparam [2:0] RESERVE_REST = REST_ENTRIES[2:0];
  localparam [2:0] RESERVE_SEND = CW_SEND_ENTRIES[2:0];

  // Check the address at AW
  wire [CW_CMD_W-1:0] aw_cmd = s_db_awaddr[CW_DB_CMD_LSB+:CW_CMD_W];
  wire aw_send = (aw_cmd == CW_CMD_SEND);
  wire aw_rsvd_ok = (s_db_awaddr[CW_DB_RSVD_LSB+:CW_DB_RSVD_W] == {CW_DB_RSVD_W{1'b0}});
  wire aw_single_ok = (s_db_awlen == {CW_AXI_LEN_W{1'b0}}) &&
                      (s_db_awsize == CW_DB_AWSIZE) &&
                      (s_db_awburst != BURST_RSVD);
  wire aw_mgmt_ok = !s_db_awaddr[CW_DB_MGMT_BIT] || (aw_cmd == CW_CMD_IMM_PUT) ||
                    (aw_cmd == CW_CMD_GET);

  // Take a send only as one plain 64-byte burst
  wire aw_send_ok = (s_db_awlen == CW_DB_SEND_AWLEN) &&
                    (s_db_awsize == SEND_AWSIZE) &&
                    (s_db_awburst == CW_AXI_BURST_INCR) &&
                    !s_db_awaddr[CW_DB_MGMT_BIT] &&
                    !s_db_awaddr[CW_DB_BYPASS_BIT];
  wire aw_ok = aw_rsvd_ok && (aw_send ? aw_send_ok : (aw_single_ok && aw_mgmt_ok));

  reg live_reg;
  wire aw_fifo_ready;
  wire [AW_COUNT_W-1:0] aw_count;
  wire aw_hs = s_db_awvalid && s_db_awready;
  wire [AW_ENTRY_W-1:0] aw_entry = {s_db_awid, s_db_awlen, aw_ok, s_db_awaddr[FIELD_LSB+:FIELD_W]};

  // Addresses waiting for their data beats
  wire head_valid;
  wire [AW_ENTRY_W-1:0] head_entry;
  wire [DB_ID_W-1:0] head_id = head_entry[AW_ENTRY_W-1-:DB_ID_W];
  wire [CW_AXI_LEN_W-1:0] head_len = head_entry[FIELD_W+1+:CW_AXI_LEN_W];
  wire head_ok = head_entry[FIELD_W];
  wire [FIELD_W-1:0] head_fields = head_entry[FIELD_W-1:0];
  wire head_send = head_valid && head_ok && (head_fields[CMD_LSB+:CW_CMD_W] == CW_CMD_SEND);

  // Reserve the rest of a send before its first beat
  reg rest_reserved_reg;
  wire rest_take = head_send && !rest_reserved_reg && cmdq_space_send;
  wire rest_ready = !head_send || rest_reserved_reg || cmdq_space_send;

  // Beat position and response credits
  reg [CW_AXI_LEN_W-1:0] beat_reg;
  reg [CREDIT_W-1:0] credit_reg;
  reg [CREDIT_W-1:0] credit_next;

  wire w_hs = s_db_wvalid && s_db_wready;
  wire w_last = (beat_reg == head_len);
  wire burst_done = w_hs && w_last;

  // Hold the first beat of a send
  reg [CW_BEAT_W-1:0] first_data_reg;
  reg first_ok_reg;
  wire w_beat_ok = s_db_wlast && (head_send ? (s_db_wstrb == CW_DB_SEND_WSTRB) && first_ok_reg :
      (s_db_wstrb == CW_DB_WSTRB));

  // Check the context flags
  reg check_valid_reg;
  reg [DB_ID_W-1:0] check_id_reg;
  reg check_ok_reg;
  reg check_send_reg;
  reg [FIELD_W-1:0] check_fields_reg;
  reg [CW_BEAT_W-1:0] check_data_reg;

  wire [CW_CTX_W-1:0] check_src = check_fields_reg[SRC_CTX_LSB+:CW_CTX_W];
  wire check_rights = check_fields_reg[MGMT_BIT] || check_fields_reg[BYPASS_BIT];
  wire check_accept = check_ok_reg && global_enable && ctx_enable[check_src] &&
                      !ctx_teardown[check_src] && (!check_rights || ctx_priv[check_src]);
  wire [DATA_W-1:0] check_entry_data = check_send_reg ? first_data_reg[DATA_W-1:0] :
      check_data_reg[DATA_W-1:0];

  // Write the send data entries right behind entry 0
  reg [REST_W-1:0] rest_data_reg;
  reg [REST_LEFT_W-1:0] rest_left_reg;
  wire rest_issue = (rest_left_reg != {REST_LEFT_W{1'b0}});

  // The last beat of a burst waits until its queue write cannot fall among a send's entries. A
  // send's last beat blocks the next one for three cycles, which still allows a send in four.
  wire write_busy = (check_valid_reg && check_send_reg) ||
                    (rest_left_reg > {{(REST_LEFT_W - 1) {1'b0}}, 1'b1});

  // Push a teardown marker after queued doorbells
  wire mark_issue = td_mark_valid && live_reg && cmdq_space && !head_valid && !check_valid_reg &&
      !rest_issue;
  wire [CW_CQ_W-1:0] mark_entry = {
    CW_CQ_KIND_MARKER,
    {(CW_CQ_KIND_LSB - CW_CQ_DST_CTX_LSB) {1'b0}},
    td_mark_ctx,
    {CW_CQ_SRC_CTX_LSB{1'b0}}
  };

  // Register the outcome
  reg cmd_valid_reg;
  reg [CW_CQ_W-1:0] cmd_data_reg;
  reg [2:0] release_reg;
  reg resp_valid_reg;
  reg [DB_ID_W-1:0] resp_id_reg;
  reg [CW_AXI_RESP_W-1:0] resp_code_reg;

  // Queue B responses
  // The credits keep the FIFO input ready.
  wire b_fifo_ready;
  wire [B_COUNT_W-1:0] b_count;
  wire [B_ENTRY_W-1:0] b_entry;
  wire b_hs = s_db_bvalid && s_db_bready;

  // Read responder state
  reg ar_ready_reg;
  reg r_valid_reg;
  reg r_last_reg;
  reg [DB_ID_W-1:0] r_id_reg;
  reg [CW_AXI_LEN_W-1:0] r_left_reg;
  wire ar_hs = s_db_arvalid && s_db_arready;
  wire r_hs = s_db_rvalid && s_db_rready;

  // The window base and AR attributes are not decoded, and the FIFO counts are not needed.
  // The bound checker watches b_fifo_ready.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, s_db_awaddr[CW_ADDR_W-1:CW_DB_WINDOW_W], s_db_araddr, s_db_arsize,
                     s_db_arburst, b_fifo_ready, aw_count, b_count};
  /* verilator lint_on UNUSEDSIGNAL */

  // A cycle that reserves the rest of a send takes no AW, so that one cycle never reserves more
  // than the queue's registered space flags promise.
  assign s_db_awready = live_reg && cmdq_space && aw_fifo_ready && !td_mark_valid && !rest_take;
  assign s_db_wready = head_valid && (credit_reg != {CREDIT_W{1'b0}}) && rest_ready &&
      (!w_last || !write_busy);
  assign cmdq_reserve = rest_take ? RESERVE_REST : ((aw_hs || mark_issue) ? RESERVE_ONE : 3'd0);
  assign cmdq_release = release_reg;
  assign reject = (release_reg != 3'd0);
  assign m_cmd_valid = cmd_valid_reg;
  assign m_cmd_data = cmd_data_reg;
  assign s_db_bid = b_entry[B_ENTRY_W-1:2];
  assign s_db_bresp = b_entry[CW_AXI_RESP_W-1:0];
  assign s_db_arready = ar_ready_reg;
  assign td_mark_ready = mark_issue;
  assign s_db_rvalid = r_valid_reg;
  assign s_db_rid = r_id_reg;
  assign s_db_rlast = r_last_reg;
  assign s_db_rdata = {CW_BEAT_W{1'b0}};
  assign s_db_rresp = CW_AXI_RESP_SLVERR;

  // Accepted addresses
  cw_fifo #(
      .WIDTH(AW_ENTRY_W),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_hs),
      .s_ready(aw_fifo_ready),
      .s_data (aw_entry),
      .m_valid(head_valid),
      .m_ready(burst_done),
      .m_data (head_entry),
      .count  (aw_count)
  );

  // Write responses in AW order
  cw_fifo #(
      .WIDTH(B_ENTRY_W),
      .DEPTH(B_DEPTH)
  ) u_b_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(resp_valid_reg),
      .s_ready(b_fifo_ready),
      .s_data ({resp_id_reg, resp_code_reg}),
      .m_valid(s_db_bvalid),
      .m_ready(s_db_bready),
      .m_data (b_entry),
      .count  (b_count)
  );

  // Claim and return B credits
  always @* begin
    credit_next = credit_reg;
    if (burst_done && !b_hs) begin
      credit_next = credit_reg - 1'b1;
    end else if (b_hs && !burst_done) begin
      credit_next = credit_reg + 1'b1;
    end
  end

  // Advance the write pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg          <= 1'b0;
      beat_reg          <= {CW_AXI_LEN_W{1'b0}};
      credit_reg        <= B_DEPTH[CREDIT_W-1:0];
      check_valid_reg   <= 1'b0;
      cmd_valid_reg     <= 1'b0;
      release_reg       <= 3'd0;
      resp_valid_reg    <= 1'b0;
      rest_reserved_reg <= 1'b0;
      rest_left_reg     <= {REST_LEFT_W{1'b0}};
    end else begin
      live_reg        <= 1'b1;
      credit_reg      <= credit_next;
      check_valid_reg <= burst_done;
      cmd_valid_reg   <= (check_valid_reg && check_accept) || mark_issue || rest_issue;
      resp_valid_reg  <= check_valid_reg;
      if (w_hs) begin
        beat_reg <= w_last ? {CW_AXI_LEN_W{1'b0}} : beat_reg + 1'b1;
      end

      // Return every entry a refused doorbell reserved
      if (check_valid_reg && !check_accept) begin
        release_reg <= check_send_reg ? RESERVE_SEND : RESERVE_ONE;
      end else begin
        release_reg <= 3'd0;
      end

      // Track the reservation of the head send
      if (burst_done) begin
        rest_reserved_reg <= 1'b0;
      end else if (rest_take) begin
        rest_reserved_reg <= 1'b1;
      end

      // Count the send data entries still to write
      if (check_valid_reg && check_accept && check_send_reg) begin
        rest_left_reg <= RESERVE_REST[REST_LEFT_W-1:0];
      end else if (rest_issue) begin
        rest_left_reg <= rest_left_reg - 1'b1;
      end
    end
  end

  // Capture the first beat
  always @(posedge clk) begin
    if (w_hs && !w_last) begin
      first_data_reg <= s_db_wdata;
      first_ok_reg   <= (s_db_wstrb == CW_DB_SEND_WSTRB) && !s_db_wlast;
    end
  end

  // Capture the last beat
  always @(posedge clk) begin
    if (burst_done) begin
      check_id_reg     <= head_id;
      check_ok_reg     <= head_ok && w_beat_ok;
      check_send_reg   <= head_send;
      check_fields_reg <= head_fields;
      check_data_reg   <= s_db_wdata;
    end
  end

  // Build the entries and response
  always @(posedge clk) begin
    if (mark_issue) begin
      cmd_data_reg <= mark_entry;
    end else if (rest_issue) begin
      cmd_data_reg <= {
        CW_CQ_KIND_SEND_DATA, cmd_data_reg[CW_CQ_KIND_LSB-1:DATA_W], rest_data_reg[DATA_W-1:0]
      };
    end else if (check_valid_reg) begin
      cmd_data_reg <= {CW_CQ_KIND_CMD, check_fields_reg, check_entry_data};
    end
    if (check_valid_reg) begin
      resp_id_reg   <= check_id_reg;
      resp_code_reg <= check_accept ? CW_AXI_RESP_OKAY : CW_AXI_RESP_SLVERR;
    end
  end

  // Keep message bytes [63:16] of a send
  always @(posedge clk) begin
    if (check_valid_reg && check_send_reg) begin
      rest_data_reg <= {check_data_reg, first_data_reg[CW_BEAT_W-1:DATA_W]};
    end else if (rest_issue) begin
      rest_data_reg <= rest_data_reg >> DATA_W;
    end
  end

  // Answer reads with SLVERR
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_ready_reg <= 1'b0;
      r_valid_reg  <= 1'b0;
      r_last_reg   <= 1'b0;
      r_left_reg   <= {CW_AXI_LEN_W{1'b0}};
    end else if (ar_hs) begin
      ar_ready_reg <= 1'b0;
      r_valid_reg  <= 1'b1;
      r_last_reg   <= (s_db_arlen == {CW_AXI_LEN_W{1'b0}});
      r_left_reg   <= s_db_arlen;
    end else if (r_hs) begin
      ar_ready_reg <= r_last_reg;
      r_valid_reg  <= !r_last_reg;
      r_last_reg   <= (r_left_reg == {{(CW_AXI_LEN_W - 1) {1'b0}}, 1'b1});
      r_left_reg   <= r_left_reg - 1'b1;
    end else if (!r_valid_reg) begin
      ar_ready_reg <= 1'b1;
    end
  end

  // Capture the read ID
  always @(posedge clk) begin
    if (ar_hs) begin
      r_id_reg <= s_db_arid;
    end
  end

endmodule
