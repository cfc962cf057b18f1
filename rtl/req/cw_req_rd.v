// Requester read engine

module cw_req_rd (
    clk,
    rst_n,
    s_fetch_valid,
    s_fetch_ready,
    s_fetch_src_beat,
    s_fetch_end_beat,
    s_fetch_xlat,
    s_res_valid,
    s_res_ready,
    s_res_frame,
    s_res_fault,
    s_res_epoch,
    m_rel_valid,
    m_rel_epoch,
    m_xlat_valid,
    m_xlat_ready,
    m_xlat_fault,
    m_rd_valid,
    m_rd_ready,
    m_rd_addr,
    m_rd_len,
    m_rd_tag,
    slot_alloc,
    slot_alloc_id,
    slot_alloc_beat,
    slot_full,
    rd_last_valid,
    rd_last_slot
);

  `include "cw_rma_defs.vh"

  localparam integer BEAT_BYTES_W = $clog2(CW_STRB_W);
  localparam integer SRC_BEAT_W = CW_ADDR_W - BEAT_BYTES_W;
  localparam integer PAGE_BEAT_W = CW_PAGE_W - BEAT_BYTES_W;
  localparam integer CHUNK_BEAT_W = $clog2(CW_CHUNK_BEATS);
  localparam integer PAGE_CHUNK_W = PAGE_BEAT_W - CHUNK_BEAT_W;
  localparam integer SLOTS = CW_REQ_SLOTS;
  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer USED_W = $clog2(SLOTS + 1);
  localparam [CHUNK_BEAT_W-1:0] LAST_BEAT = {CHUNK_BEAT_W{1'b1}};

  input wire clk;
  input wire rst_n;

  input wire s_fetch_valid;
  output wire s_fetch_ready;
  input wire [SRC_BEAT_W-1:0] s_fetch_src_beat;
  input wire [PAGE_BEAT_W-1:0] s_fetch_end_beat;
  input wire s_fetch_xlat;

  // Translation results and releases
  input wire s_res_valid;
  output wire s_res_ready;
  input wire [CW_FRAME_W-1:0] s_res_frame;
  input wire s_res_fault;
  input wire s_res_epoch;
  output wire m_rel_valid;
  output wire m_rel_epoch;

  // Put translation outcomes
  output wire m_xlat_valid;
  input wire m_xlat_ready;
  output wire m_xlat_fault;

  output wire m_rd_valid;
  input wire m_rd_ready;
  output wire [CW_ADDR_W-1:0] m_rd_addr;
  output wire [CW_AXI_LEN_W-1:0] m_rd_len;
  output wire [CW_RD_TAG_W-1:0] m_rd_tag;

  // Reorder slots
  output wire slot_alloc;
  input wire [SLOT_W-1:0] slot_alloc_id;
  output wire [CHUNK_BEAT_W-1:0] slot_alloc_beat;
  input wire slot_full;

  // Last R beat per burst
  input wire rd_last_valid;
  input wire [SLOT_W-1:0] rd_last_slot;

  localparam integer FETCH_DEPTH = CW_REQ_FETCH_DEPTH;
  localparam integer FETCH_W = SRC_BEAT_W + PAGE_BEAT_W + 1;
  localparam integer FETCH_COUNT_W = $clog2(FETCH_DEPTH + 1);
  localparam integer XLAT_DEPTH = CW_REQ_FETCH_DEPTH;
  localparam integer XLAT_COUNT_W = $clog2(XLAT_DEPTH + 1);

  wire                     head_valid;
  wire [      FETCH_W-1:0] head_data;
  wire                     head_pop;
  wire [FETCH_COUNT_W-1:0] fetch_count_unused;
  wire                     xlat_fifo_ready;
  wire [ XLAT_COUNT_W-1:0] xlat_count_unused;

  // Translation of the head put
  reg                      have_reg;
  reg  [   CW_FRAME_W-1:0] frame_reg;
  reg                      epoch_reg;

  // Release walk state
  reg  [        SLOTS-1:0] done_reg;
  reg  [        SLOTS-1:0] rel_flag_reg;
  reg  [        SLOTS-1:0] rel_epoch_reg;
  reg  [       SLOT_W-1:0] walk_ptr_reg;
  reg  [       USED_W-1:0] walk_used_reg;
  reg                      rel_valid_reg;
  reg                      rel_epoch_out_reg;

  reg                      first_reg;
  reg  [ PAGE_CHUNK_W-1:0] chunk_reg;

  reg                      ar_valid_reg;
  reg  [    CW_ADDR_W-1:0] ar_addr_reg;
  reg  [ CHUNK_BEAT_W-1:0] ar_len_reg;
  reg  [       SLOT_W-1:0] ar_slot_reg;

  // Puts waiting for reads
  cw_fifo #(
      .WIDTH(FETCH_W),
      .DEPTH(FETCH_DEPTH)
  ) u_fetch_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_fetch_valid),
      .s_ready(s_fetch_ready),
      .s_data ({s_fetch_xlat, s_fetch_src_beat, s_fetch_end_beat}),
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data (head_data),
      .count  (fetch_count_unused)
  );

  wire head_xlat = head_data[FETCH_W-1];
  wire [SRC_BEAT_W-1:0] head_src_beat = head_data[FETCH_W-2:PAGE_BEAT_W];
  wire [PAGE_BEAT_W-1:0] head_end_beat = head_data[PAGE_BEAT_W-1:0];

  // Take the outcome at the head. A fault drops the put.
  wire res_take = head_valid && head_xlat && !have_reg && xlat_fifo_ready;
  wire fault_pop = res_take && s_res_valid && s_res_fault;
  wire [CW_FRAME_W-1:0] page = head_xlat ? frame_reg : head_src_beat[SRC_BEAT_W-1:PAGE_BEAT_W];

  // Cut puts into 256-byte bursts
  wire [PAGE_CHUNK_W-1:0] chunk = first_reg ? head_src_beat[PAGE_BEAT_W-1:CHUNK_BEAT_W] : chunk_reg;
  wire [CHUNK_BEAT_W-1:0] start_beat =
      first_reg ? head_src_beat[CHUNK_BEAT_W-1:0] : {CHUNK_BEAT_W{1'b0}};
  wire last_chunk = (chunk == head_end_beat[PAGE_BEAT_W-1:CHUNK_BEAT_W]);
  wire [CHUNK_BEAT_W-1:0] end_beat = last_chunk ? head_end_beat[CHUNK_BEAT_W-1:0] : LAST_BEAT;

  // Issue into a free slot
  wire slots_full = slot_full || (walk_used_reg == SLOTS[USED_W-1:0]);
  wire issue = head_valid && (!head_xlat || have_reg) && !slots_full &&
               (!ar_valid_reg || m_rd_ready);
  assign head_pop = (issue && last_chunk) || fault_pop;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_reg    <= 1'b1;
      chunk_reg    <= {PAGE_CHUNK_W{1'b0}};
      ar_valid_reg <= 1'b0;
    end else begin
      if (issue) begin
        first_reg    <= last_chunk;
        chunk_reg    <= chunk + {{(PAGE_CHUNK_W - 1) {1'b0}}, 1'b1};
        ar_valid_reg <= 1'b1;
      end else if (m_rd_ready) begin
        ar_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      ar_addr_reg <= {page, chunk, start_beat, {BEAT_BYTES_W{1'b0}}};
      ar_len_reg  <= end_beat - start_beat;
      ar_slot_reg <= slot_alloc_id;
    end
  end

  // Hold the frame per put
  always @(posedge clk) begin
    if (!rst_n) begin
      have_reg <= 1'b0;
    end else if (issue && last_chunk) begin
      have_reg <= 1'b0;
    end else if (res_take && s_res_valid && !s_res_fault) begin
      have_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (res_take && s_res_valid) begin
      frame_reg <= s_res_frame;
      epoch_reg <= s_res_epoch;
    end
  end

  // Report lookup outcomes
  cw_fifo #(
      .WIDTH(1),
      .DEPTH(XLAT_DEPTH)
  ) u_xlat_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(res_take && s_res_valid),
      .s_ready(xlat_fifo_ready),
      .s_data (s_res_fault),
      .m_valid(m_xlat_valid),
      .m_ready(m_xlat_ready),
      .m_data (m_xlat_fault),
      .count  (xlat_count_unused)
  );

  assign s_res_ready = res_take;

  // Walk the slots as their last R beats arrive
  // A release is due once the walk passes a put's last burst, because bursts can complete
  // out of order. A fault takes the release port first and delays the walk by a cycle.
  wire walk = (walk_used_reg != {USED_W{1'b0}}) && done_reg[walk_ptr_reg] && !fault_pop;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg      <= {SLOTS{1'b0}};
      walk_ptr_reg  <= {SLOT_W{1'b0}};
      walk_used_reg <= {USED_W{1'b0}};
      rel_valid_reg <= 1'b0;
    end else begin
      if (rd_last_valid) begin
        done_reg[rd_last_slot] <= 1'b1;
      end
      if (walk) begin
        done_reg[walk_ptr_reg] <= 1'b0;
        walk_ptr_reg <= walk_ptr_reg + {{(SLOT_W - 1) {1'b0}}, 1'b1};
      end
      if (issue && !walk) begin
        walk_used_reg <= walk_used_reg + {{(USED_W - 1) {1'b0}}, 1'b1};
      end else if (walk && !issue) begin
        walk_used_reg <= walk_used_reg - {{(USED_W - 1) {1'b0}}, 1'b1};
      end
      rel_valid_reg <= fault_pop || (walk && rel_flag_reg[walk_ptr_reg]);
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      rel_flag_reg[slot_alloc_id]  <= head_xlat && last_chunk;
      rel_epoch_reg[slot_alloc_id] <= epoch_reg;
    end
  end

  always @(posedge clk) begin
    if (fault_pop) begin
      rel_epoch_out_reg <= s_res_epoch;
    end else if (walk) begin
      rel_epoch_out_reg <= rel_epoch_reg[walk_ptr_reg];
    end
  end

  assign m_rel_valid     = rel_valid_reg;
  assign m_rel_epoch     = rel_epoch_out_reg;

  assign m_rd_valid      = ar_valid_reg;
  assign m_rd_addr       = ar_addr_reg;
  assign m_rd_len        = {{(CW_AXI_LEN_W - CHUNK_BEAT_W) {1'b0}}, ar_len_reg};
  assign m_rd_tag        = {{(CW_RD_TAG_W - SLOT_W) {1'b0}}, ar_slot_reg};

  assign slot_alloc      = issue;
  assign slot_alloc_beat = start_beat;

endmodule
