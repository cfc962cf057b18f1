// Completer receive slot requests

module cw_cmp_recv (
    clk,
    rst_n,
    req_push,
    req_ctx,
    m_slot_valid,
    m_slot_ready,
    m_slot_ctx,
    s_ans_valid,
    s_ans_code,
    s_ans_addr,
    s_ans_slot,
    s_ans_phase,
    ans_valid,
    ans_ready,
    ans_code,
    ans_addr,
    ans_slot,
    ans_phase,
    req_count,
    ans_open
);

  `include "cw_rma_defs.vh"

  localparam integer QUEUE_DEPTH = CW_CMP_QUEUE_DEPTH;
  localparam integer QUEUE_COUNT_W = $clog2(QUEUE_DEPTH) + 1;
  localparam integer ANS_DEPTH = 4;
  localparam integer OPEN_W = $clog2(ANS_DEPTH + 1);
  localparam integer BASE_W = CW_ADDR_W - CW_RECV_SLOT_LOG2;
  localparam integer ANS_W = CW_ERR_W + BASE_W + CW_NE_SLOT_W + 1;

  input wire clk;
  input wire rst_n;

  // Requests in header order
  input wire req_push;
  input wire [CW_CTX_W-1:0] req_ctx;

  // Receive unit
  output wire m_slot_valid;
  input wire m_slot_ready;
  output wire [CW_CTX_W-1:0] m_slot_ctx;
  input wire s_ans_valid;
  input wire [CW_ERR_W-1:0] s_ans_code;
  input wire [CW_ADDR_W-1:0] s_ans_addr;
  input wire [CW_NE_SLOT_W-1:0] s_ans_slot;
  input wire s_ans_phase;

  // Answers to the write engine
  output wire ans_valid;
  input wire ans_ready;
  output wire [CW_ERR_W-1:0] ans_code;
  output wire [CW_ADDR_W-1:0] ans_addr;
  output wire [CW_NE_SLOT_W-1:0] ans_slot;
  output wire ans_phase;

  // Levels for the checker
  output wire [QUEUE_COUNT_W-1:0] req_count;
  output wire [OPEN_W-1:0] ans_open;

  // Queue requests
  // Every request belongs to an operation in the operation queue, which is as deep, so the
  // push never finds the queue full.
  wire req_valid;
  wire req_take;
  wire [CW_CTX_W-1:0] req_head;

  /* verilator lint_off PINCONNECTEMPTY */
  cw_ram_fifo #(
      .WIDTH   (CW_CTX_W),
      .DEPTH   (QUEUE_DEPTH),
      .CNT_W   (QUEUE_COUNT_W),
      .PREFETCH(0),
      .BYPASS  (1)
  ) u_req_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (req_push),
      .s_ready (),
      .s_data  (req_ctx),
      .m_valid (req_valid),
      .m_ready (req_take),
      .m_data  (req_head),
      .count   (req_count),
      .ram_read()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Limit requests to the answer space
  // An answer has no ready, so a request is sent only while its answer has a place.
  reg [OPEN_W-1:0] open_reg;
  wire room = (open_reg != ANS_DEPTH[OPEN_W-1:0]);
  wire ans_pop = ans_valid && ans_ready;

  assign m_slot_valid = req_valid && room && rst_n;
  assign m_slot_ctx = req_head;
  assign req_take = m_slot_valid && m_slot_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= {OPEN_W{1'b0}};
    end else begin
      open_reg <= open_reg + {{(OPEN_W - 1) {1'b0}}, req_take} - {{(OPEN_W - 1) {1'b0}}, ans_pop};
    end
  end

  assign ans_open = open_reg;

  // Hold answers
  // The slot address is 128-byte aligned, so only its upper bits are kept.
  wire [ANS_W-1:0] ans_in = {
    s_ans_code, s_ans_addr[CW_ADDR_W-1:CW_RECV_SLOT_LOG2], s_ans_slot, s_ans_phase
  };
  wire [ANS_W-1:0] held_out;
  wire held_valid;

  // Pass an answer straight to an empty FIFO's reader
  // The receive unit registers its answer, so the bypass adds no long path.
  wire ans_bypass = !held_valid && ans_ready;
  wire [ANS_W-1:0] ans_out = held_valid ? held_out : ans_in;

  assign ans_valid = held_valid || s_ans_valid;

  // The answer FIFO's ready and count are left open because the request limit keeps it
  // from overflowing.
  /* verilator lint_off PINCONNECTEMPTY */
  cw_fifo #(
      .WIDTH(ANS_W),
      .DEPTH(ANS_DEPTH)
  ) u_ans_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_ans_valid && !ans_bypass),
      .s_ready(),
      .s_data (ans_in),
      .m_valid(held_valid),
      .m_ready(ans_ready && held_valid),
      .m_data (held_out),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Bits below the slot size are always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_addr = &{1'b0, s_ans_addr[CW_RECV_SLOT_LOG2-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  assign ans_code  = ans_out[ANS_W-1-:CW_ERR_W];
  assign ans_addr  = {ans_out[1+CW_NE_SLOT_W+:BASE_W], {CW_RECV_SLOT_LOG2{1'b0}}};
  assign ans_slot  = ans_out[1+:CW_NE_SLOT_W];
  assign ans_phase = ans_out[0];

endmodule
