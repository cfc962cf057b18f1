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
    cw_awblock,
    cw_awfire,
    cw_bvalid
);

  `include "cw_rma_defs.vh"

  localparam integer WORD_W = CW_ADDR_W - CW_HAZ_WORD_LSB;
  localparam integer BEAT_LSB = $clog2(CW_STRB_W);
  localparam integer CHUNK_LSB = $clog2(CW_CHUNK_BYTES);
  localparam integer CHUNK_W = CW_ADDR_W - CHUNK_LSB;
  localparam integer BEAT_INDEX_W = CHUNK_LSB - BEAT_LSB;
  localparam integer LANE_REQ = 0;
  localparam integer LANE_RSP = 1;
  // Request-lane writes outstanding are bounded by its B FIFO of 64 slots
  localparam integer REQ_OUT_W = 8;
  localparam integer RSP_OUT_W = $clog2(CW_CMPRSP_WSLOTS + 1);

  input wire clk;
  input wire rst_n;

  // Word of the atomic waiting at the input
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

  // Completer write gate
  input wire [CW_RSP_CMP_CLIENTS-1:0] cw_awvalid;
  input wire [CW_RSP_CMP_CLIENTS*CW_ADDR_W-1:0] cw_awaddr;
  input wire [CW_RSP_CMP_CLIENTS*CW_AXI_LEN_W-1:0] cw_awlen;
  output wire [CW_RSP_CMP_CLIENTS-1:0] cw_awblock;
  input wire [CW_RSP_CMP_CLIENTS-1:0] cw_awfire;
  input wire [CW_RSP_CMP_CLIENTS-1:0] cw_bvalid;

  reg [CW_HAZ_ENTRIES-1:0] live_reg;
  reg [WORD_W-1:0] word_reg[0:CW_HAZ_ENTRIES-1];
  reg [REQ_OUT_W-1:0] req_wait_reg[0:CW_HAZ_ENTRIES-1];
  reg [CW_HAZ_ENTRIES-1:0] drain_reg;
  reg [REQ_OUT_W-1:0] req_out_reg;
  reg [RSP_OUT_W-1:0] rsp_out_reg;

  // Count completer writes between AW handshake and B
  wire    [     REQ_OUT_W-1:0] req_out_next =
      req_out_reg + {{(REQ_OUT_W - 1) {1'b0}}, cw_awfire[LANE_REQ]} -
      {{(REQ_OUT_W - 1) {1'b0}}, cw_bvalid[LANE_REQ]};
  wire    [     RSP_OUT_W-1:0] rsp_out_next =
      rsp_out_reg + {{(RSP_OUT_W - 1) {1'b0}}, cw_awfire[LANE_RSP]} -
      {{(RSP_OUT_W - 1) {1'b0}}, cw_bvalid[LANE_RSP]};

  always @(posedge clk) begin
    if (!rst_n) begin
      req_out_reg <= {REQ_OUT_W{1'b0}};
      rsp_out_reg <= {RSP_OUT_W{1'b0}};
    end else begin
      req_out_reg <= req_out_next;
      rsp_out_reg <= rsp_out_next;
    end
  end

  // Match the waiting atomic against live words
  reg [CW_HAZ_ENTRIES-1:0] word_match;

  integer match_index;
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

  // Wait for earlier completer writes
  // An atomic waits for every completer write whose AW handshake came no later
  // than its insert, overlapping or not. The gate does not see the response
  // lane's sub-ID, so for that lane the entry waits until no write is
  // outstanding, and the lane's AWs are held until then.
  integer wait_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      drain_reg <= {CW_HAZ_ENTRIES{1'b0}};
      for (wait_index = 0; wait_index < CW_HAZ_ENTRIES; wait_index = wait_index + 1) begin
        req_wait_reg[wait_index] <= {REQ_OUT_W{1'b0}};
      end
    end else begin
      for (wait_index = 0; wait_index < CW_HAZ_ENTRIES; wait_index = wait_index + 1) begin
        if (insert_valid && (insert_entry == wait_index[CW_HAZ_INDEX_W-1:0])) begin
          req_wait_reg[wait_index] <= req_out_next;
          drain_reg[wait_index] <= (rsp_out_next != {RSP_OUT_W{1'b0}});
        end else begin
          if (cw_bvalid[LANE_REQ] && (req_wait_reg[wait_index] != {REQ_OUT_W{1'b0}})) begin
            req_wait_reg[wait_index] <= req_wait_reg[wait_index] - 1'b1;
          end
          if (rsp_out_reg == {RSP_OUT_W{1'b0}}) begin
            drain_reg[wait_index] <= 1'b0;
          end
        end
      end
    end
  end

  // Compare each presented AW with the live words
  reg     [CW_RSP_CMP_CLIENTS-1:0] covered;
  reg     [           CHUNK_W-1:0] aw_chunk;
  reg     [      BEAT_INDEX_W-1:0] aw_first;
  reg     [      BEAT_INDEX_W-1:0] aw_last;
  reg     [      BEAT_INDEX_W-1:0] entry_beat;
  reg     [           CHUNK_W-1:0] entry_chunk;
  integer                          lane;

  integer                          cover_index;
  always @* begin
    covered = {CW_RSP_CMP_CLIENTS{1'b0}};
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
    end
  end

  assign cw_awblock[LANE_REQ] = cw_awvalid[LANE_REQ] && covered[LANE_REQ];
  assign cw_awblock[LANE_RSP] = cw_awvalid[LANE_RSP] &&
      (covered[LANE_RSP] || (drain_reg != {CW_HAZ_ENTRIES{1'b0}}));

  // Export the table
  genvar entry;
  generate
    for (entry = 0; entry < CW_HAZ_ENTRIES; entry = entry + 1) begin : g_export
      assign entry_word[entry*WORD_W+:WORD_W] = word_reg[entry];
      assign entry_wait[entry] = (req_wait_reg[entry] != {REQ_OUT_W{1'b0}}) || drain_reg[entry];
    end
  endgenerate

  assign entry_live = live_reg;

endmodule
