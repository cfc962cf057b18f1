// Requester read engine

module cw_req_rd (
    input wire clk,
    input wire rst_n,

    input  wire        s_fetch_valid,
    output wire        s_fetch_ready,
    input  wire [42:0] s_fetch_src_beat,
    input  wire [ 6:0] s_fetch_end_beat,

    output wire        m_rd_valid,
    input  wire        m_rd_ready,
    output wire [47:0] m_rd_addr,
    output wire [ 7:0] m_rd_len,
    output wire [ 7:0] m_rd_tag,

    // Reorder slots
    output wire       slot_alloc,
    output wire [4:0] slot_alloc_id,
    output wire [2:0] slot_alloc_beat,
    input  wire       slot_free
);

  `include "cw_rma_defs.vh"

  localparam integer FETCH_DEPTH = 16;
  localparam integer BEAT_BYTES_W = 5;
  localparam integer SRC_BEAT_W = CW_ADDR_W - BEAT_BYTES_W;
  localparam integer END_BEAT_W = CW_PAGE_W - BEAT_BYTES_W;
  localparam integer FETCH_W = SRC_BEAT_W + END_BEAT_W;
  localparam integer SLOTS = 32;

  wire               head_valid;
  wire [FETCH_W-1:0] head_data;
  wire               head_pop;
  wire [        4:0] fetch_count_unused;

  reg                first_reg;
  reg  [        3:0] chunk_reg;
  reg  [        4:0] alloc_ptr_reg;
  reg  [        5:0] used_reg;

  reg                ar_valid_reg;
  reg  [       47:0] ar_addr_reg;
  reg  [        2:0] ar_len_reg;
  reg  [        4:0] ar_slot_reg;

  // Queue of puts waiting for reads
  cw_fifo #(
      .WIDTH(FETCH_W),
      .DEPTH(FETCH_DEPTH)
  ) u_fetch_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_fetch_valid),
      .s_ready(s_fetch_ready),
      .s_data ({s_fetch_src_beat, s_fetch_end_beat}),
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data (head_data),
      .count  (fetch_count_unused)
  );

  wire [SRC_BEAT_W-1:0] head_src_beat = head_data[FETCH_W-1:END_BEAT_W];
  wire [END_BEAT_W-1:0] head_end_beat = head_data[END_BEAT_W-1:0];

  // Cut the head put into 256-byte bursts
  wire [           3:0] chunk = first_reg ? head_src_beat[6:3] : chunk_reg;
  wire [           2:0] start_beat = first_reg ? head_src_beat[2:0] : 3'd0;
  wire                  last_chunk = (chunk == head_end_beat[6:3]);
  wire [           2:0] end_beat = last_chunk ? head_end_beat[2:0] : 3'd7;

  // Issue when a slot is free and the request register is empty
  wire                  slots_full = (used_reg == SLOTS[5:0]);
  wire                  issue = head_valid && !slots_full && (!ar_valid_reg || m_rd_ready);
  assign head_pop = issue && last_chunk;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_reg     <= 1'b1;
      chunk_reg     <= 4'd0;
      alloc_ptr_reg <= 5'd0;
      ar_valid_reg  <= 1'b0;
    end else begin
      if (issue) begin
        first_reg     <= last_chunk;
        chunk_reg     <= chunk + 4'd1;
        alloc_ptr_reg <= alloc_ptr_reg + 5'd1;
        ar_valid_reg  <= 1'b1;
      end else if (m_rd_ready) begin
        ar_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      ar_addr_reg <= {head_src_beat[42:7], chunk, start_beat, 5'd0};
      ar_len_reg  <= end_beat - start_beat;
      ar_slot_reg <= alloc_ptr_reg;
    end
  end

  // Count slots in use. Slots are handed out in ring order because the
  // builder frees them in the same order, so no free-slot search is needed.
  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg <= 6'd0;
    end else if (issue && !slot_free) begin
      used_reg <= used_reg + 6'd1;
    end else if (slot_free && !issue) begin
      used_reg <= used_reg - 6'd1;
    end
  end

  assign m_rd_valid      = ar_valid_reg;
  assign m_rd_addr       = ar_addr_reg;
  assign m_rd_len        = {5'd0, ar_len_reg};
  assign m_rd_tag        = {3'd0, ar_slot_reg};

  assign slot_alloc      = issue;
  assign slot_alloc_id   = alloc_ptr_reg;
  assign slot_alloc_beat = start_beat;

endmodule
