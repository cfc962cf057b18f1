// Notification entry and MSI writes

module cw_ntf_out (
    clk,
    rst_n,
    ex_valid,
    room,
    scan_room,
    entry_push,
    entry_ctx,
    entry_addr,
    entry_data,
    entry_rec,
    msi_push,
    msi_ctx,
    msi_data,
    msi_addr,
    fail_valid,
    fail_msi,
    fail_force,
    fail_ctx,
    fail_cmd,
    fail_addr,
    recb_valid,
    recb_ctx,
    td_ctx,
    td_idle,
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
    s_wr_bresp
);

  `include "cw_rma_defs.vh"

  localparam integer BASE_W = CW_ADDR_W - CW_RING_BASE_LSB;
  localparam integer ENTRY_DEPTH = 4;
  localparam integer MSI_DEPTH = 8;
  localparam integer ENTRY_COUNT_W = $clog2(ENTRY_DEPTH + 1);
  localparam integer MSI_COUNT_W = $clog2(MSI_DEPTH + 1);
  localparam integer SEQ_W = 10;
  localparam integer ENTRY_QUEUE_W = BASE_W + CW_NE_W;
  localparam integer MSI_ADDR_W = CW_ADDR_W - CW_MSI_ADDR_LSB;
  localparam integer MSI_QUEUE_W = MSI_ADDR_W + SEQ_W + CW_MSI_DATA_W;
  localparam integer HALF_STRB = CW_STRB_W / 2;
  localparam integer LANE_W = CW_STRB_W / CW_REG_STRB_W;
  localparam integer LANE_SEL_W = $clog2(LANE_W);
  localparam integer OPEN_DEPTH = 1 << (SEQ_W - 1);
  localparam integer OPEN_W = SEQ_W - 1;
  localparam integer ENTRY_INFO_W = CW_CTX_W + BASE_W + CW_CMD_W + 2;
  localparam integer MSI_INFO_W = CW_CTX_W + MSI_ADDR_W;
  // Writes pushed and not yet answered stay below half the sequence space, so the sign of a
  // difference orders two sequence numbers.
  localparam [SEQ_W-1:0] OPEN_LIMIT = (1 << (SEQ_W - 1)) - 4;

  input wire clk;
  input wire rst_n;

  // Room for the next grant
  input wire ex_valid;
  output wire room;
  output wire scan_room;

  // Requests from the execute stage
  input wire entry_push;
  input wire [CW_CTX_W-1:0] entry_ctx;
  input wire [BASE_W-1:0] entry_addr;
  input wire [CW_NE_W-1:0] entry_data;
  input wire entry_rec;
  input wire msi_push;
  input wire [CW_CTX_W-1:0] msi_ctx;
  input wire [CW_MSI_DATA_W-1:0] msi_data;
  input wire [CW_ADDR_W-1:0] msi_addr;

  // Writes answered with an error
  output wire fail_valid;
  output wire fail_msi;
  output wire fail_force;
  output wire [CW_CTX_W-1:0] fail_ctx;
  output wire [CW_CMD_W-1:0] fail_cmd;
  output wire [CW_ADDR_W-1:0] fail_addr;

  // Answered receive records
  output wire recb_valid;
  output wire [CW_CTX_W-1:0] recb_ctx;

  // Teardown view of the writes
  input wire [CW_CTX_W-1:0] td_ctx;
  output wire td_idle;

  // AXI master write client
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

  // Sequence counters
  reg [SEQ_W-1:0] entry_seq_reg;
  reg [SEQ_W-1:0] entry_done_reg;
  reg [SEQ_W-1:0] msi_seq_reg;
  reg [SEQ_W-1:0] msi_done_reg;

  wire b_entry = s_wr_bvalid && (s_wr_bid == CW_NTF_SUB_ENTRY);
  wire b_msi = s_wr_bvalid && (s_wr_bid == CW_NTF_SUB_MSI);
  wire [SEQ_W-1:0] entry_seq_next = entry_seq_reg + {{(SEQ_W - 1) {1'b0}}, entry_push};
  wire [SEQ_W-1:0] entry_done_next = entry_done_reg + {{(SEQ_W - 1) {1'b0}}, b_entry};
  wire [SEQ_W-1:0] msi_seq_next = msi_seq_reg + {{(SEQ_W - 1) {1'b0}}, msi_push};
  wire [SEQ_W-1:0] msi_done_next = msi_done_reg + {{(SEQ_W - 1) {1'b0}}, b_msi};

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_seq_reg  <= {SEQ_W{1'b0}};
      entry_done_reg <= {SEQ_W{1'b0}};
      msi_seq_reg    <= {SEQ_W{1'b0}};
      msi_done_reg   <= {SEQ_W{1'b0}};
    end else begin
      entry_seq_reg  <= entry_seq_next;
      entry_done_reg <= entry_done_next;
      msi_seq_reg    <= msi_seq_next;
      msi_done_reg   <= msi_done_next;
    end
  end

  // Entry queue
  wire                     entry_valid;
  wire                     entry_pop;
  wire [ENTRY_QUEUE_W-1:0] entry_head;
  wire [ENTRY_COUNT_W-1:0] entry_count;
  wire                     entry_store;

  // The input ready is unused because pushes are limited by room.
  /* verilator lint_off PINCONNECTEMPTY */
  cw_fifo #(
      .WIDTH(ENTRY_QUEUE_W),
      .DEPTH(ENTRY_DEPTH)
  ) u_entry_q (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(entry_store),
      .s_ready(),
      .s_data ({entry_addr, entry_data}),
      .m_valid(entry_valid),
      .m_ready(entry_pop),
      .m_data (entry_head),
      .count  (entry_count)
  );

  // MSI queue
  // Each MSI waits for the entries pushed up to its own.
  wire                   msi_valid;
  wire                   msi_pop;
  wire [MSI_QUEUE_W-1:0] msi_head;
  wire [MSI_COUNT_W-1:0] msi_count;

  cw_fifo #(
      .WIDTH(MSI_QUEUE_W),
      .DEPTH(MSI_DEPTH)
  ) u_msi_q (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(msi_push),
      .s_ready(),
      .s_data ({msi_addr[CW_ADDR_W-1:CW_MSI_ADDR_LSB], entry_seq_next, msi_data}),
      .m_valid(msi_valid),
      .m_ready(msi_pop),
      .m_data (msi_head),
      .count  (msi_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [      SEQ_W-1:0] msi_wait = msi_head[CW_MSI_DATA_W+:SEQ_W];
  wire [      SEQ_W-1:0] msi_behind = entry_done_reg - msi_wait;
  wire                   msi_ready = msi_valid && !msi_behind[SEQ_W-1];

  // Room beyond the execute stage
  // The operation in execute pushes in this cycle and is counted in the open writes only in
  // the next, so it takes its place in the open count as it does in the queue count.
  wire [      SEQ_W-1:0] entry_open = entry_seq_reg - entry_done_reg;
  wire [      SEQ_W-1:0] msi_open = msi_seq_reg - msi_done_reg;
  wire [ENTRY_COUNT_W:0] entry_need = {1'b0, entry_count} + {{ENTRY_COUNT_W{1'b0}}, ex_valid};
  wire [  MSI_COUNT_W:0] msi_need = {1'b0, msi_count} + {{MSI_COUNT_W{1'b0}}, ex_valid};
  wire [      SEQ_W-1:0] entry_open_need = entry_open + {{(SEQ_W - 1) {1'b0}}, ex_valid};
  wire [      SEQ_W-1:0] msi_open_need = msi_open + {{(SEQ_W - 1) {1'b0}}, ex_valid};

  // Keep the last MSI place for the holdoff scanner
  // Notifications stop one place short of a full MSI queue to avoid holding a scanner visit
  // behind a burst of notifications that decide MSIs.
  wire                   msi_open_ok = (msi_open_need < OPEN_LIMIT);

  assign room = (entry_need < ENTRY_DEPTH[ENTRY_COUNT_W:0]) &&
                (msi_need < MSI_DEPTH[MSI_COUNT_W:0] - 1'b1) &&
                (entry_open_need < OPEN_LIMIT) && msi_open_ok;
  assign scan_room = (msi_need < MSI_DEPTH[MSI_COUNT_W:0]) && msi_open_ok;

  // Pick the write on the client
  // The choice holds from the first cycle a write is presented until both of its handshakes
  // are done. A ready MSI goes ahead of queued entries.
  reg  held_reg;
  reg  aw_done_reg;
  reg  w_done_reg;
  reg  sel_msi_reg;

  // An entry that meets an idle client is presented straight from the execute stage, which
  // saves the queue's cycle on the final-B-to-AWVALID path. It is queued only when the client
  // does not take both halves at once, and the queue head then presents the same write.
  wire bypass = entry_push && !held_reg && !entry_valid && !msi_ready;

  wire sel_msi = held_reg ? sel_msi_reg : msi_ready;
  wire cur_valid = sel_msi ? msi_ready : (entry_valid || bypass);
  wire aw_fire = m_wr_awvalid && m_wr_awready;
  wire w_fire = m_wr_wvalid && m_wr_wready;
  wire write_done = cur_valid && (aw_done_reg || aw_fire) && (w_done_reg || w_fire);

  assign entry_pop   = write_done && !sel_msi && entry_valid;
  assign msi_pop     = write_done && sel_msi;
  assign entry_store = entry_push && !(bypass && write_done);

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg    <= 1'b0;
      aw_done_reg <= 1'b0;
      w_done_reg  <= 1'b0;
      sel_msi_reg <= 1'b0;
    end else begin
      held_reg <= cur_valid && !write_done;
      if (write_done) begin
        aw_done_reg <= 1'b0;
        w_done_reg  <= 1'b0;
      end else begin
        aw_done_reg <= aw_done_reg || aw_fire;
        w_done_reg  <= w_done_reg || w_fire;
      end
      sel_msi_reg <= sel_msi;
    end
  end

  // Entry beat on its half
  wire [BASE_W-1:0] head_addr = entry_valid ? entry_head[CW_NE_W+:BASE_W] : entry_addr;
  wire [CW_NE_W-1:0] head_entry = entry_valid ? entry_head[0+:CW_NE_W] : entry_data;
  wire upper_half = head_addr[0];
  wire [CW_STRB_W-1:0] entry_strb = upper_half ? {{HALF_STRB{1'b1}}, {HALF_STRB{1'b0}}} :
                                                  {{HALF_STRB{1'b0}}, {HALF_STRB{1'b1}}};

  // MSI beat on its 4-byte lane
  // The MSI address is taken when the MSI is queued so that it is stable while presented.
  wire [MSI_ADDR_W-1:0] head_msi_addr = msi_head[SEQ_W+CW_MSI_DATA_W+:MSI_ADDR_W];
  wire [CW_ADDR_W-1:0] msi_word_addr = {head_msi_addr, {CW_MSI_ADDR_LSB{1'b0}}};
  wire [LANE_SEL_W-1:0] msi_lane = head_msi_addr[0+:LANE_SEL_W];
  wire [CW_MSI_DATA_W-1:0] head_msi = msi_head[0+:CW_MSI_DATA_W];
  wire [CW_STRB_W-1:0] msi_strb =
      {{(CW_STRB_W - CW_REG_STRB_W) {1'b0}}, {CW_REG_STRB_W{1'b1}}} << {msi_lane, 2'b00};

  assign m_wr_awvalid = rst_n && !aw_done_reg && cur_valid;
  assign m_wr_awaddr  = sel_msi ? msi_word_addr : {head_addr, {CW_RING_BASE_LSB{1'b0}}};
  assign m_wr_awlen   = {CW_AXI_LEN_W{1'b0}};
  assign m_wr_awid    = sel_msi ? CW_NTF_SUB_MSI : CW_NTF_SUB_ENTRY;
  assign m_wr_wvalid  = rst_n && !w_done_reg && cur_valid;
  assign m_wr_wdata   = sel_msi ? {LANE_W{head_msi}} : {2{head_entry}};
  assign m_wr_wstrb   = sel_msi ? msi_strb : entry_strb;
  assign m_wr_wlast   = 1'b1;

  // Track the last write of the teardown context
  // A change of context takes every write still open, because the new
  // context's writes were not tracked before. The busy flag is set without
  // comparing, and it clears in the next cycle when nothing is open.
  reg [CW_CTX_W-1:0] td_ctx_reg;
  reg td_entry_busy_reg;
  reg [SEQ_W-1:0] td_entry_last_reg;
  reg td_msi_busy_reg;
  reg [SEQ_W-1:0] td_msi_last_reg;

  wire td_same = (td_ctx == td_ctx_reg);
  wire entry_all_done = (entry_seq_reg == entry_done_reg);
  wire msi_all_done = (msi_seq_reg == msi_done_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      td_ctx_reg        <= {CW_CTX_W{1'b0}};
      td_entry_busy_reg <= 1'b0;
      td_entry_last_reg <= {SEQ_W{1'b0}};
      td_msi_busy_reg   <= 1'b0;
      td_msi_last_reg   <= {SEQ_W{1'b0}};
    end else begin
      td_ctx_reg <= td_ctx;

      if (!td_same || (entry_push && (entry_ctx == td_ctx))) begin
        td_entry_last_reg <= entry_seq_next;
        td_entry_busy_reg <= 1'b1;
      end else if (entry_done_next == td_entry_last_reg) begin
        td_entry_busy_reg <= 1'b0;
      end

      if (!td_same || (msi_push && (msi_ctx == td_ctx))) begin
        td_msi_last_reg <= msi_seq_next;
        td_msi_busy_reg <= 1'b1;
      end else if (msi_done_next == td_msi_last_reg) begin
        td_msi_busy_reg <= 1'b0;
      end
    end
  end

  assign td_idle = td_same ? (!td_entry_busy_reg && !td_msi_busy_reg) :
                             (entry_all_done && msi_all_done);

  // Keep error report details
  // Open writes stay below OPEN_DEPTH, so the low sequence bits name a write uniquely and the
  // read of an answered write never meets its own push.
  wire [ENTRY_INFO_W-1:0] entry_info;
  wire [  MSI_INFO_W-1:0] msi_info;

  cw_ram_1r1w #(
      .DEPTH(OPEN_DEPTH),
      .WIDTH(ENTRY_INFO_W)
  ) u_entry_info (
      .clk    (clk),
      .wr_en  (entry_push),
      .wr_addr(entry_seq_reg[OPEN_W-1:0]),
      .wr_data({entry_ctx, entry_addr, entry_data[CW_NE_CMD_LSB+:CW_CMD_W], entry_rec, msi_push}),
      .rd_en  (b_entry),
      .rd_addr(entry_done_reg[OPEN_W-1:0]),
      .rd_data(entry_info)
  );

  cw_ram_1r1w #(
      .DEPTH(OPEN_DEPTH),
      .WIDTH(MSI_INFO_W)
  ) u_msi_info (
      .clk    (clk),
      .wr_en  (msi_push),
      .wr_addr(msi_seq_reg[OPEN_W-1:0]),
      .wr_data({msi_ctx, msi_addr[CW_ADDR_W-1:CW_MSI_ADDR_LSB]}),
      .rd_en  (b_msi),
      .rd_addr(msi_done_reg[OPEN_W-1:0]),
      .rd_data(msi_info)
  );

  // Report a failed write
  reg done_entry_reg;
  reg fail_entry_reg;
  reg fail_msi_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_entry_reg <= 1'b0;
      fail_entry_reg <= 1'b0;
      fail_msi_reg   <= 1'b0;
    end else begin
      done_entry_reg <= b_entry;
      fail_entry_reg <= b_entry && (s_wr_bresp != CW_AXI_RESP_OKAY);
      fail_msi_reg   <= b_msi && (s_wr_bresp != CW_AXI_RESP_OKAY);
    end
  end

  wire [CW_CTX_W-1:0] entry_info_ctx = entry_info[ENTRY_INFO_W-1-:CW_CTX_W];
  wire [BASE_W-1:0] entry_info_addr = entry_info[CW_CMD_W+2+:BASE_W];
  wire [CW_CMD_W-1:0] entry_info_cmd = entry_info[2+:CW_CMD_W];
  wire entry_info_rec = entry_info[1];
  wire entry_info_msi = entry_info[0];
  wire [CW_CTX_W-1:0] msi_info_ctx = msi_info[MSI_INFO_W-1-:CW_CTX_W];
  wire [MSI_ADDR_W-1:0] msi_info_addr = msi_info[0+:MSI_ADDR_W];

  assign fail_valid = fail_entry_reg || fail_msi_reg;
  assign fail_msi = fail_msi_reg;
  assign fail_force = fail_entry_reg && !entry_info_msi;
  assign fail_ctx = fail_msi_reg ? msi_info_ctx : entry_info_ctx;
  assign fail_cmd = fail_msi_reg ? {CW_CMD_W{1'b0}} : entry_info_cmd;
  assign fail_addr = fail_msi_reg ? {msi_info_addr, {CW_MSI_ADDR_LSB{1'b0}}} :
                                    {entry_info_addr, {CW_RING_BASE_LSB{1'b0}}};

  // Report every record B
  assign recb_valid = done_entry_reg && entry_info_rec;
  assign recb_ctx = entry_info_ctx;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = &{1'b0, msi_addr[0+:CW_MSI_ADDR_LSB]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
