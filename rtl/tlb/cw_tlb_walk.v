// Translation table walks

module cw_tlb_walk (
    clk,
    rst_n,
    tt_base,
    join_page,
    join_hit,
    join_walk,
    free_any,
    free_walk,
    issue,
    issue_page,
    issue_epoch,
    mark_stale,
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
    ret_valid,
    ret_walk,
    ret_page,
    ret_tte,
    ret_error,
    ret_stale,
    ret_epoch,
    busy
);

  `include "cw_rma_defs.vh"

  localparam integer WALK_W = $clog2(CW_TLB_WALKS);
  localparam integer BEAT_ADDR_LSB = $clog2(CW_STRB_W);
  localparam integer BEAT_ADDR_W = CW_ADDR_W - BEAT_ADDR_LSB;
  localparam integer ENTRY_SEL_LSB = $clog2(CW_TTE_W / 8);
  localparam integer ENTRY_SEL_W = $clog2(CW_BEAT_W / CW_TTE_W);
  localparam integer AR_W = WALK_W + BEAT_ADDR_W;
  localparam integer AR_COUNT_W = $clog2(CW_TLB_WALKS + 1);

  input wire clk;
  input wire rst_n;
  input wire [CW_ADDR_W-1:0] tt_base;

  // Lookups from the compare stage
  input wire [CW_PAGE_NUM_W-1:0] join_page;
  output wire join_hit;
  output reg [WALK_W-1:0] join_walk;
  output wire free_any;
  output reg [WALK_W-1:0] free_walk;
  input wire issue;
  input wire [CW_PAGE_NUM_W-1:0] issue_page;
  input wire issue_epoch;
  input wire mark_stale;

  // Table reads
  output wire m_rd_valid;
  input wire m_rd_ready;
  output wire [CW_ADDR_W-1:0] m_rd_addr;
  output wire [CW_AXI_LEN_W-1:0] m_rd_len;
  output wire [CW_RD_TAG_W-1:0] m_rd_tag;
  input wire s_rd_valid;
  input wire [CW_BEAT_W-1:0] s_rd_data;
  input wire [CW_AXI_RESP_W-1:0] s_rd_resp;
  input wire s_rd_last;
  input wire [CW_RD_TAG_W-1:0] s_rd_tag;

  // Returned walk
  output wire ret_valid;
  output wire [WALK_W-1:0] ret_walk;
  output wire [CW_PAGE_NUM_W-1:0] ret_page;
  output wire [CW_TTE_W-1:0] ret_tte;
  output wire ret_error;
  output wire ret_stale;
  output wire ret_epoch;
  output wire [CW_TLB_WALKS-1:0] busy;

  reg [CW_TLB_WALKS-1:0] busy_reg;
  reg [CW_TLB_WALKS-1:0] stale_reg;
  reg [CW_TLB_WALKS-1:0] epoch_reg;
  reg [CW_PAGE_NUM_W-1:0] page_reg[0:CW_TLB_WALKS-1];
  reg [ENTRY_SEL_W-1:0] entry_sel_reg[0:CW_TLB_WALKS-1];
  reg ret_valid_reg;
  reg [WALK_W-1:0] ret_walk_reg;
  reg [CW_TTE_W-1:0] ret_tte_reg;
  reg ret_error_reg;
  integer walk;
  integer slot;

  assign busy = busy_reg;

  // Find joinable and free walks
  reg [CW_TLB_WALKS-1:0] joinable;

  always @* begin
    join_walk = {WALK_W{1'b0}};
    free_walk = {WALK_W{1'b0}};
    for (walk = CW_TLB_WALKS - 1; walk >= 0; walk = walk - 1) begin
      joinable[walk] = busy_reg[walk] && !stale_reg[walk] && (page_reg[walk] == join_page);
      if (joinable[walk]) begin
        join_walk = walk[WALK_W-1:0];
      end
      if (!busy_reg[walk]) begin
        free_walk = walk[WALK_W-1:0];
      end
    end
  end

  assign join_hit = |joinable;
  assign free_any = !(&busy_reg);

  // Place the entry address
  localparam integer ENTRY_ADDR_W = CW_ADDR_W - ENTRY_SEL_LSB;
  wire [ENTRY_ADDR_W-1:0] entry_addr = tt_base[CW_ADDR_W-1:ENTRY_SEL_LSB] +
      {{(ENTRY_ADDR_W - CW_PAGE_NUM_W) {1'b0}}, issue_page};

  // Walk table
  wire ret_done = ret_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= {CW_TLB_WALKS{1'b0}};
      stale_reg <= {CW_TLB_WALKS{1'b0}};
      epoch_reg <= {CW_TLB_WALKS{1'b0}};
    end else begin
      for (slot = 0; slot < CW_TLB_WALKS; slot = slot + 1) begin
        if (issue && free_walk == slot[WALK_W-1:0]) begin
          busy_reg[slot]  <= 1'b1;
          stale_reg[slot] <= 1'b0;
          epoch_reg[slot] <= issue_epoch;
        end else begin
          if (ret_done && ret_walk_reg == slot[WALK_W-1:0]) begin
            busy_reg[slot] <= 1'b0;
          end
          if (mark_stale && busy_reg[slot]) begin
            stale_reg[slot] <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      page_reg[free_walk]      <= issue_page;
      entry_sel_reg[free_walk] <= entry_addr[0+:ENTRY_SEL_W];
    end
  end

  // Queue reads in issue order
  wire [      AR_W-1:0] ar_head;
  wire                  ar_ready;
  wire [AR_COUNT_W-1:0] ar_count;

  cw_fifo #(
      .WIDTH(AR_W),
      .DEPTH(CW_TLB_WALKS),
      .CNT_W(AR_COUNT_W)
  ) u_ar_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue),
      .s_ready(ar_ready),
      .s_data ({free_walk, entry_addr[ENTRY_SEL_W+:BEAT_ADDR_W]}),
      .m_valid(m_rd_valid),
      .m_ready(m_rd_ready),
      .m_data (ar_head),
      .count  (ar_count)
  );

  assign m_rd_addr = {ar_head[0+:BEAT_ADDR_W], {BEAT_ADDR_LSB{1'b0}}};
  assign m_rd_len  = {CW_AXI_LEN_W{1'b0}};
  assign m_rd_tag  = {{(CW_RD_TAG_W - WALK_W) {1'b0}}, ar_head[BEAT_ADDR_W+:WALK_W]};

  // Register the returned entry
  wire [WALK_W-1:0] beat_walk = s_rd_tag[WALK_W-1:0];
  wire [ENTRY_SEL_W-1:0] beat_sel = entry_sel_reg[beat_walk];

  always @(posedge clk) begin
    if (!rst_n) begin
      ret_valid_reg <= 1'b0;
      ret_walk_reg  <= {WALK_W{1'b0}};
      ret_tte_reg   <= {CW_TTE_W{1'b0}};
      ret_error_reg <= 1'b0;
    end else begin
      ret_valid_reg <= s_rd_valid && busy_reg[beat_walk];
      if (s_rd_valid) begin
        ret_walk_reg  <= beat_walk;
        ret_tte_reg   <= s_rd_data[beat_sel*CW_TTE_W+:CW_TTE_W];
        ret_error_reg <= (s_rd_resp != CW_AXI_RESP_OKAY);
      end
    end
  end

  assign ret_valid = ret_valid_reg;
  assign ret_walk  = ret_walk_reg;
  assign ret_page  = page_reg[ret_walk_reg];
  assign ret_tte   = ret_tte_reg;
  assign ret_error = ret_error_reg;
  assign ret_stale = stale_reg[ret_walk_reg];
  assign ret_epoch = epoch_reg[ret_walk_reg];

  // The queue cannot fill with one read per walk, and every beat is the last.
  wire unused_ok = &{1'b0, tt_base[ENTRY_SEL_LSB-1:0], ar_ready, ar_count, s_rd_last, s_rd_tag[CW_RD_TAG_W-1:WALK_W]};

endmodule
