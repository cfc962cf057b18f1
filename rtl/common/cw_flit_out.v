// Egress rotation and flit queue

module cw_flit_out #(
    parameter integer SIDE_W = 3,
    parameter [SIDE_W-1:0] FIRST_SIDE = {SIDE_W{1'b0}}
) (
    clk,
    rst_n,
    op_valid,
    op_read,
    op_second,
    op_rot,
    op_side,
    op_insert,
    op_insert_data,
    op_blank,
    rd_data,
    s_flit_valid,
    s_flit_data,
    s_flit_side,
    flit_credit,
    pipe_empty,
    m_pkt_valid,
    m_pkt_ready,
    m_pkt_data,
    m_pkt_side
);

  `include "cw_rma_defs.vh"

  localparam integer BEAT_BYTES_W = $clog2(CW_STRB_W);

  input wire clk;
  input wire rst_n;

  // Beats in issue order
  input wire op_valid;
  input wire op_read;
  input wire op_second;
  input wire [BEAT_BYTES_W-1:0] op_rot;
  input wire [SIDE_W-1:0] op_side;
  input wire op_insert;
  input wire [CW_BEAT_W-1:0] op_insert_data;
  input wire op_blank;
  input wire [CW_BEAT_W-1:0] rd_data;

  // Whole flits
  input wire s_flit_valid;
  input wire [CW_FLIT_W-1:0] s_flit_data;
  input wire [SIDE_W-1:0] s_flit_side;

  output wire flit_credit;
  output wire pipe_empty;

  output wire m_pkt_valid;
  input wire m_pkt_ready;
  output wire [CW_BEAT_W-1:0] m_pkt_data;
  output wire [SIDE_W-1:0] m_pkt_side;

  // Flit queue entry
  localparam integer FLIT_DEPTH = CW_OUT_FLITS;
  localparam integer FLIT_COUNT_W = $clog2(FLIT_DEPTH + 1);
  localparam integer ENTRY_W = CW_FLIT_W + SIDE_W;

  // Rotation window
  localparam integer FINE_W = 2;
  localparam integer BYTE_W = 8;
  localparam integer WORD_W = BYTE_W << FINE_W;
  localparam integer PREV_W = CW_BEAT_W - BYTE_W;
  localparam integer WINDOW_W = CW_BEAT_W + PREV_W;
  localparam integer COARSE_W = CW_BEAT_W + WORD_W - BYTE_W;

  // Stage one, word rotation
  reg                    s1_valid_reg;
  reg                    s1_read_reg;
  reg                    s1_second_reg;
  reg [      SIDE_W-1:0] s1_side_reg;
  reg                    s1_insert_reg;
  reg                    s1_blank_reg;
  reg [BEAT_BYTES_W-1:0] s1_rot_reg;
  reg [   CW_BEAT_W-1:0] s1_insert_data_reg;
  reg [      PREV_W-1:0] prev_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_read_reg  <= 1'b0;
    end else begin
      s1_valid_reg <= op_valid;
      s1_read_reg  <= op_read;
    end
  end

  always @(posedge clk) begin
    s1_second_reg <= op_second;
    s1_side_reg   <= op_side;
    s1_insert_reg <= op_insert;
    s1_blank_reg  <= op_blank;
    s1_rot_reg    <= op_rot;
    if (op_insert) begin
      s1_insert_data_reg <= op_insert_data;
    end
  end

  // Keep the older beat
  always @(posedge clk) begin
    if (s1_read_reg) begin
      prev_reg <= rd_data[CW_BEAT_W-1:BYTE_W];
    end
  end

  // A rotation of r takes bytes r+1 to r+32 of the two-beat window. The low byte of the
  // older beat is not used.
  wire [WINDOW_W-1:0] window = {rd_data, prev_reg};
  wire [COARSE_W-1:0] coarse = window[s1_rot_reg[BEAT_BYTES_W-1:FINE_W]*WORD_W+:COARSE_W];

  // Pass inserted beats around the rotation and zero blank beats
  wire [COARSE_W-1:0] s1_insert_wide = {{(COARSE_W - CW_BEAT_W) {1'b0}}, s1_insert_data_reg};
  wire [COARSE_W-1:0] s1_data =
      s1_insert_reg ? s1_insert_wide : s1_blank_reg ? {COARSE_W{1'b0}} : coarse;
  wire s1_fixed = s1_insert_reg || s1_blank_reg;

  // Stage two, byte rotation
  reg s2_valid_reg;
  reg s2_second_reg;
  reg [SIDE_W-1:0] s2_side_reg;
  reg [FINE_W-1:0] s2_rot_reg;
  reg [COARSE_W-1:0] s2_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_second_reg <= s1_second_reg;
    s2_side_reg   <= s1_side_reg;
    s2_rot_reg    <= s1_fixed ? {FINE_W{1'b0}} : s1_rot_reg[FINE_W-1:0];
    s2_data_reg   <= s1_data;
  end

  wire [CW_BEAT_W-1:0] beat = s2_data_reg[s2_rot_reg*BYTE_W+:CW_BEAT_W];

  // Pair beats into flits
  reg  [CW_BEAT_W-1:0] first_reg;
  reg  [   SIDE_W-1:0] first_side_reg;

  always @(posedge clk) begin
    if (s2_valid_reg && !s2_second_reg) begin
      first_reg      <= beat;
      first_side_reg <= s2_side_reg;
    end
  end

  wire pair_push = s2_valid_reg && s2_second_reg;
  wire [SIDE_W-1:0] pair_side = (first_side_reg & FIRST_SIDE) | (s2_side_reg & ~FIRST_SIDE);
  wire queue_push = s_flit_valid || pair_push;
  wire [ENTRY_W-1:0] queue_in =
      s_flit_valid ? {s_flit_side, s_flit_data} : {pair_side, beat, first_reg};

  // Port flit queue
  wire queue_valid;
  wire [ENTRY_W-1:0] queue_out;
  reg half_reg;
  wire queue_ready_unused;
  wire [FLIT_COUNT_W-1:0] queue_count_unused;
  wire queue_pop = queue_valid && m_pkt_ready && half_reg;

  cw_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(FLIT_DEPTH)
  ) u_flit_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(queue_push),
      .s_ready(queue_ready_unused),
      .s_data (queue_in),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_out),
      .count  (queue_count_unused)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      half_reg <= 1'b0;
    end else if (queue_valid && m_pkt_ready) begin
      half_reg <= !half_reg;
    end
  end

  // Reserve flit space at issue to avoid a pipeline stall
  reg  [FLIT_COUNT_W-1:0] credit_reg;
  wire                    credit_take = s_flit_valid || (op_valid && !op_second);

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= FLIT_DEPTH[FLIT_COUNT_W-1:0];
    end else if (credit_take && !queue_pop) begin
      credit_reg <= credit_reg - 1'b1;
    end else if (queue_pop && !credit_take) begin
      credit_reg <= credit_reg + 1'b1;
    end
  end

  assign flit_credit = (credit_reg != {FLIT_COUNT_W{1'b0}});
  assign pipe_empty  = !s1_valid_reg && !s2_valid_reg;

  // Show the first-beat side bits with the first half and the rest with the second
  wire [SIDE_W-1:0] half_side = half_reg ? ~FIRST_SIDE : FIRST_SIDE;

  assign m_pkt_valid = queue_valid;
  assign m_pkt_data  = half_reg ? queue_out[CW_BEAT_W+:CW_BEAT_W] : queue_out[0+:CW_BEAT_W];
  assign m_pkt_side  = half_side & queue_out[CW_FLIT_W+:SIDE_W];

endmodule
