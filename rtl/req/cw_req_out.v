// Requester payload rotation and output

module cw_req_out (
    clk,
    rst_n,
    op_beat,
    op_read,
    op_second,
    op_tail,
    op_abort,
    op_rot,
    head_push,
    head_tail,
    head_flit,
    rd_data,
    flit_credit,
    pipe_empty,
    m_pkt_valid,
    m_pkt_ready,
    m_pkt_data,
    m_pkt_head,
    m_pkt_tail,
    m_pkt_abort
);

  `include "cw_rma_defs.vh"

  localparam integer BEAT_BYTES_W = $clog2(CW_STRB_W);

  input wire clk;
  input wire rst_n;

  input wire op_beat;
  input wire op_read;
  input wire op_second;
  input wire op_tail;
  input wire op_abort;
  input wire [BEAT_BYTES_W-1:0] op_rot;
  input wire head_push;
  input wire head_tail;
  input wire [CW_FLIT_W-1:0] head_flit;
  input wire [CW_BEAT_W-1:0] rd_data;

  output wire flit_credit;
  output wire pipe_empty;

  output wire m_pkt_valid;
  input wire m_pkt_ready;
  output wire [CW_BEAT_W-1:0] m_pkt_data;
  output wire m_pkt_head;
  output wire m_pkt_tail;
  output wire m_pkt_abort;

  // Flit queue entry layout
  localparam integer FLIT_DEPTH = CW_OUT_FLITS;
  localparam integer FLIT_COUNT_W = $clog2(FLIT_DEPTH + 1);
  localparam integer FLIT_ABORT_BIT = CW_FLIT_W;
  localparam integer FLIT_TAIL_BIT = CW_FLIT_W + 1;
  localparam integer FLIT_HEAD_BIT = CW_FLIT_W + 2;
  localparam integer FLIT_W = CW_FLIT_W + 3;

  // Rotation window
  localparam integer FINE_W = 2;
  localparam integer PREV_W = CW_BEAT_W - 8;
  localparam integer WINDOW_W = CW_BEAT_W + PREV_W;
  localparam integer COARSE_W = CW_BEAT_W + 24;

  // Stage one, word rotation
  reg                    s1_valid_reg;
  reg                    s1_read_reg;
  reg                    s1_second_reg;
  reg                    s1_tail_reg;
  reg                    s1_abort_reg;
  reg [BEAT_BYTES_W-1:0] s1_rot_reg;
  reg [      PREV_W-1:0] prev_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_read_reg  <= 1'b0;
    end else begin
      s1_valid_reg <= op_beat;
      s1_read_reg  <= op_read;
    end
  end

  always @(posedge clk) begin
    s1_second_reg <= op_second;
    s1_tail_reg   <= op_tail;
    s1_abort_reg  <= op_abort;
    s1_rot_reg    <= op_rot;
  end

  // Keep the previous beat
  always @(posedge clk) begin
    if (s1_read_reg) begin
      prev_reg <= rd_data[CW_BEAT_W-1:8];
    end
  end

  // A rotation of r takes bytes r+1 to r+32 of the two-beat window. The low byte of the
  // older beat is not used.
  wire [WINDOW_W-1:0] window = {rd_data, prev_reg};
  reg  [COARSE_W-1:0] coarse;

  always @(*) begin
    case (s1_rot_reg[BEAT_BYTES_W-1:FINE_W])
      3'd0: coarse = window[0+:COARSE_W];
      3'd1: coarse = window[32+:COARSE_W];
      3'd2: coarse = window[64+:COARSE_W];
      3'd3: coarse = window[96+:COARSE_W];
      3'd4: coarse = window[128+:COARSE_W];
      3'd5: coarse = window[160+:COARSE_W];
      3'd6: coarse = window[192+:COARSE_W];
      default: coarse = window[224+:COARSE_W];
    endcase
  end

  // Stage two, byte rotation
  reg                s2_valid_reg;
  reg                s2_second_reg;
  reg                s2_tail_reg;
  reg                s2_abort_reg;
  reg [  FINE_W-1:0] s2_rot_reg;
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
    s2_tail_reg   <= s1_tail_reg;
    s2_abort_reg  <= s1_abort_reg;
    s2_rot_reg    <= s1_rot_reg[FINE_W-1:0];
    s2_data_reg   <= coarse;
  end

  reg [CW_BEAT_W-1:0] beat;

  always @(*) begin
    case (s2_rot_reg)
      2'd0: beat = s2_data_reg[0+:CW_BEAT_W];
      2'd1: beat = s2_data_reg[8+:CW_BEAT_W];
      2'd2: beat = s2_data_reg[16+:CW_BEAT_W];
      default: beat = s2_data_reg[24+:CW_BEAT_W];
    endcase
  end

  // Pair beats into flits
  reg [CW_BEAT_W-1:0] first_reg;

  always @(posedge clk) begin
    if (s2_valid_reg && !s2_second_reg) begin
      first_reg <= beat;
    end
  end

  wire pair_push = s2_valid_reg && s2_second_reg;
  wire flit_push = head_push || pair_push;
  wire [FLIT_W-1:0] flit_in = head_push ? {1'b1, head_tail, 1'b0, head_flit} :
      {1'b0, s2_tail_reg, s2_abort_reg, beat, first_reg};

  // Port flit queue
  wire flit_valid;
  wire [FLIT_W-1:0] flit_out;
  reg half_reg;
  wire flit_ready_unused;
  wire [FLIT_COUNT_W-1:0] flit_count_unused;
  wire flit_pop = flit_valid && m_pkt_ready && half_reg;

  cw_fifo #(
      .WIDTH(FLIT_W),
      .DEPTH(FLIT_DEPTH)
  ) u_flit_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(flit_push),
      .s_ready(flit_ready_unused),
      .s_data (flit_in),
      .m_valid(flit_valid),
      .m_ready(flit_pop),
      .m_data (flit_out),
      .count  (flit_count_unused)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      half_reg <= 1'b0;
    end else if (flit_valid && m_pkt_ready) begin
      half_reg <= !half_reg;
    end
  end

  // Reserve flit space at issue to avoid a pipeline stall
  reg  [FLIT_COUNT_W-1:0] credit_reg;
  wire                    credit_take = head_push || (op_beat && !op_second);

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= FLIT_DEPTH[FLIT_COUNT_W-1:0];
    end else if (credit_take && !flit_pop) begin
      credit_reg <= credit_reg - {{(FLIT_COUNT_W - 1) {1'b0}}, 1'b1};
    end else if (flit_pop && !credit_take) begin
      credit_reg <= credit_reg + {{(FLIT_COUNT_W - 1) {1'b0}}, 1'b1};
    end
  end

  assign flit_credit = (credit_reg != {FLIT_COUNT_W{1'b0}});
  assign pipe_empty  = !s1_valid_reg && !s2_valid_reg;

  assign m_pkt_valid = flit_valid;
  assign m_pkt_data  = half_reg ? flit_out[CW_BEAT_W+:CW_BEAT_W] : flit_out[CW_BEAT_W-1:0];
  assign m_pkt_head  = !half_reg && flit_out[FLIT_HEAD_BIT];
  assign m_pkt_tail  = half_reg && flit_out[FLIT_TAIL_BIT];
  assign m_pkt_abort = half_reg && flit_out[FLIT_ABORT_BIT];

endmodule
