// Responder hazard table and completer write gate

module cw_rsp_haz (
    clk,
    rst_n,
    lookup_word,
    lookup_hit,
    insert_valid,
    insert_entry,
    remove,
    entry_word,
    entry_live,
    entry_wait,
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
  localparam integer CHUNK_LSB = $clog2(CW_CHUNK_BYTES);
  localparam integer CHUNK_W = CW_ADDR_W - CHUNK_LSB;
  localparam integer BEAT_INDEX_W = CHUNK_LSB - BEAT_LSB;
  localparam integer LANE_REQ = 0;
  localparam integer LANE_RSP = 1;
  localparam integer SLOTS = CW_CMPRSP_WSLOTS;
  localparam integer SLOT_W = CW_WR_SUB_ID_W;
  // Outstanding request-lane writes are bounded by its B FIFO of 64 slots.
  localparam integer REQ_OUT_W = 8;

  input wire clk;
  input wire rst_n;

  // Waiting atomic word
  input wire [WORD_W-1:0] lookup_word;
  output wire lookup_hit;

  // Table updates
  input wire insert_valid;
  input wire [CW_HAZ_INDEX_W-1:0] insert_entry;
  input wire [CW_HAZ_ENTRIES-1:0] remove;

  // Table contents
  output wire [CW_HAZ_ENTRIES*WORD_W-1:0] entry_word;
  output wire [CW_HAZ_ENTRIES-1:0] entry_live;
  output wire [CW_HAZ_ENTRIES-1:0] entry_wait;

  // Completer write gate (slot of the response lane AW)
  input wire [CW_RSP_CMP_CLIENTS-1:0] cw_awvalid;
  input wire [CW_RSP_CMP_CLIENTS*CW_ADDR_W-1:0] cw_awaddr;
  input wire [CW_RSP_CMP_CLIENTS*CW_AXI_LEN_W-1:0] cw_awlen;
  input wire [SLOT_W-1:0] cw_awslot;
  output wire [CW_RSP_CMP_CLIENTS-1:0] cw_awblock;
  input wire [CW_RSP_CMP_CLIENTS-1:0] cw_awfire;
  input wire [CW_RSP_CMP_CLIENTS-1:0] cw_bvalid;
  input wire [SLOT_W-1:0] cw_bid;

  reg     [    CW_HAZ_ENTRIES-1:0] live_reg;
  reg     [            WORD_W-1:0] word_reg    [0:CW_HAZ_ENTRIES-1];
  reg     [         REQ_OUT_W-1:0] req_wait_reg[0:CW_HAZ_ENTRIES-1];
  reg     [             SLOTS-1:0] snap_reg    [0:CW_HAZ_ENTRIES-1];
  reg     [         REQ_OUT_W-1:0] req_out_reg;
  reg     [             SLOTS-1:0] rsp_out_reg;
  reg     [CW_RSP_CMP_CLIENTS-1:0] passed_reg;

  // Match the waiting atomic
  reg     [    CW_HAZ_ENTRIES-1:0] word_match;

  integer                          match_index;
  always @* begin
    for (match_index = 0; match_index < CW_HAZ_ENTRIES; match_index = match_index + 1) begin
      word_match[match_index] = live_reg[match_index] && (word_reg[match_index] == lookup_word);
    end
  end

  assign lookup_hit = (word_match != {CW_HAZ_ENTRIES{1'b0}});

  // Insert and remove words
  integer live_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= {CW_HAZ_ENTRIES{1'b0}};
    end else begin
      for (live_index = 0; live_index < CW_HAZ_ENTRIES; live_index = live_index + 1) begin
        if (insert_valid && (insert_entry == live_index[CW_HAZ_INDEX_W-1:0])) begin
          live_reg[live_index] <= 1'b1;
        end else if (remove[live_index]) begin
          live_reg[live_index] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (insert_valid) begin
      word_reg[insert_entry] <= lookup_word;
    end
  end

  // Compare AWs with live words
  reg     [CW_RSP_CMP_CLIENTS-1:0] covered;
  reg     [           CHUNK_W-1:0] aw_chunk;
  reg     [      BEAT_INDEX_W-1:0] aw_first;
  reg     [      BEAT_INDEX_W-1:0] aw_last;
  reg     [      BEAT_INDEX_W-1:0] entry_beat;
  reg     [           CHUNK_W-1:0] entry_chunk;
  reg     [      BEAT_INDEX_W-1:0] insert_beat;
  reg     [           CHUNK_W-1:0] insert_chunk;
  integer                          lane;

  integer                          cover_index;
  always @* begin
    covered = {CW_RSP_CMP_CLIENTS{1'b0}};
    insert_beat = lookup_word[BEAT_LSB-CW_HAZ_WORD_LSB+:BEAT_INDEX_W];
    insert_chunk = lookup_word[CHUNK_LSB-CW_HAZ_WORD_LSB+:CHUNK_W];
    for (lane = 0; lane < CW_RSP_CMP_CLIENTS; lane = lane + 1) begin
      aw_chunk = cw_awaddr[lane*CW_ADDR_W+CHUNK_LSB+:CHUNK_W];
      aw_first = cw_awaddr[lane*CW_ADDR_W+BEAT_LSB+:BEAT_INDEX_W];
      aw_last  = aw_first + cw_awlen[lane*CW_AXI_LEN_W+:BEAT_INDEX_W];
      for (cover_index = 0; cover_index < CW_HAZ_ENTRIES; cover_index = cover_index + 1) begin
        entry_beat  = word_reg[cover_index][BEAT_LSB-CW_HAZ_WORD_LSB+:BEAT_INDEX_W];
        entry_chunk = word_reg[cover_index][CHUNK_LSB-CW_HAZ_WORD_LSB+:CHUNK_W];
        if (live_reg[cover_index] && (entry_chunk == aw_chunk) && (entry_beat >= aw_first) &&
            (entry_beat <= aw_last)) begin
          covered[lane] = 1'b1;
        end
      end
      if (insert_valid && (insert_chunk == aw_chunk) && (insert_beat >= aw_first) &&
          (insert_beat <= aw_last)) begin
        covered[lane] = 1'b1;
      end
    end
  end

  // Check each AW once
  // A passed write is never blocked again, because an atomic inserted after the pass already
  // waits for it and blocking the write would deadlock the two.
  wire [CW_RSP_CMP_CLIENTS-1:0] check = cw_awvalid & ~passed_reg;
  wire [CW_RSP_CMP_CLIENTS-1:0] pass = check & ~covered;

  assign cw_awblock = check & covered;

  always @(posedge clk) begin
    if (!rst_n) begin
      passed_reg <= {CW_RSP_CMP_CLIENTS{1'b0}};
    end else begin
      passed_reg <= (passed_reg | pass) & ~cw_awfire;
    end
  end

  // Count request-lane writes
  wire [REQ_OUT_W-1:0] req_out_next =
      req_out_reg + {{(REQ_OUT_W - 1) {1'b0}}, pass[LANE_REQ]} -
      {{(REQ_OUT_W - 1) {1'b0}}, cw_bvalid[LANE_REQ]};

  // Mark response-lane slots
  wire [SLOTS-1:0] rsp_set = {{(SLOTS - 1) {1'b0}}, pass[LANE_RSP]} << cw_awslot;
  wire [SLOTS-1:0] rsp_clear = {{(SLOTS - 1) {1'b0}}, cw_bvalid[LANE_RSP]} << cw_bid;
  wire [SLOTS-1:0] rsp_out_next = (rsp_out_reg & ~rsp_clear) | rsp_set;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_out_reg <= {REQ_OUT_W{1'b0}};
      rsp_out_reg <= {SLOTS{1'b0}};
    end else begin
      req_out_reg <= req_out_next;
      rsp_out_reg <= rsp_out_next;
    end
  end

  // Snapshot outstanding writes at insert
  // The request lane's writes share one AXI ID, so their B responses return in pass order
  // and a count of those ahead is exact. Response-lane slots keep one bit each until their B.
  integer wait_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (wait_index = 0; wait_index < CW_HAZ_ENTRIES; wait_index = wait_index + 1) begin
        req_wait_reg[wait_index] <= {REQ_OUT_W{1'b0}};
        snap_reg[wait_index] <= {SLOTS{1'b0}};
      end
    end else begin
      for (wait_index = 0; wait_index < CW_HAZ_ENTRIES; wait_index = wait_index + 1) begin
        if (insert_valid && (insert_entry == wait_index[CW_HAZ_INDEX_W-1:0])) begin
          req_wait_reg[wait_index] <= req_out_next;
          snap_reg[wait_index] <= rsp_out_next;
        end else begin
          if (cw_bvalid[LANE_REQ] && (req_wait_reg[wait_index] != {REQ_OUT_W{1'b0}})) begin
            req_wait_reg[wait_index] <= req_wait_reg[wait_index] - 1'b1;
          end
          snap_reg[wait_index] <= snap_reg[wait_index] & rsp_out_next;
        end
      end
    end
  end

  // Export the table
  genvar entry;
  generate
    for (entry = 0; entry < CW_HAZ_ENTRIES; entry = entry + 1) begin : g_export
      assign entry_word[entry*WORD_W+:WORD_W] = word_reg[entry];
      assign entry_wait[entry] = (req_wait_reg[entry] != {REQ_OUT_W{1'b0}}) ||
          ((snap_reg[entry] & rsp_out_reg) != {SLOTS{1'b0}});
    end
  endgenerate

  assign entry_live = live_reg;

endmodule
