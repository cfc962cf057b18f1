// Receive unit

module cw_rcv (
    clk,
    rst_n,
    s_slot_valid,
    s_slot_ready,
    s_slot_ctx,
    m_ans_valid,
    m_ans_code,
    m_ans_addr,
    m_ans_slot,
    m_ans_phase,
    s_recb_valid,
    s_recb_ctx,
    s_rcvop_valid,
    s_rcvop_ready,
    s_rcvop_write,
    s_rcvop_ctx,
    s_rcvop_index,
    s_rcvop_wdata,
    s_rcvop_wstrb,
    m_rcvop_valid,
    m_rcvop_rdata,
    td_start,
    td_ctx,
    recv_full
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  // Slot requests from the completer, answered in request order
  input wire s_slot_valid;
  output wire s_slot_ready;
  input wire [CW_CTX_W-1:0] s_slot_ctx;
  output wire m_ans_valid;
  output wire [CW_ERR_W-1:0] m_ans_code;
  output wire [CW_ADDR_W-1:0] m_ans_addr;
  output wire [CW_NE_SLOT_W-1:0] m_ans_slot;
  output wire m_ans_phase;

  // Record B reports from the notification engine
  input wire s_recb_valid;
  input wire [CW_CTX_W-1:0] s_recb_ctx;

  // Register operations
  input wire s_rcvop_valid;
  output wire s_rcvop_ready;
  input wire s_rcvop_write;
  input wire [CW_CTX_W-1:0] s_rcvop_ctx;
  input wire [CW_RCVOP_INDEX_W-1:0] s_rcvop_index;
  input wire [CW_REG_DATA_W-1:0] s_rcvop_wdata;
  input wire [CW_REG_STRB_W-1:0] s_rcvop_wstrb;
  output wire m_rcvop_valid;
  output wire [CW_REG_DATA_W-1:0] m_rcvop_rdata;

  // Teardown start and refusal count
  input wire td_start;
  input wire [CW_CTX_W-1:0] td_ctx;
  output wire recv_full;

  // Interface placeholder until the ring table is in
  assign s_slot_ready = 1'b0;
  assign m_ans_valid = 1'b0;
  assign m_ans_code = CW_ERR_NONE;
  assign m_ans_addr = {CW_ADDR_W{1'b0}};
  assign m_ans_slot = {CW_NE_SLOT_W{1'b0}};
  assign m_ans_phase = 1'b0;
  assign s_rcvop_ready = 1'b0;
  assign m_rcvop_valid = 1'b0;
  assign m_rcvop_rdata = {CW_REG_DATA_W{1'b0}};
  assign recv_full = 1'b0;

endmodule
