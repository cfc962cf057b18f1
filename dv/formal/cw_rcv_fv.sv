// Receive unit proof harness

module cw_rcv_fv (
    clk,
    rst_n,
    s_slot_valid,
    s_slot_ctx,
    s_recb_valid,
    s_recb_ctx,
    s_rcvop_valid,
    s_rcvop_write,
    s_rcvop_ctx,
    s_rcvop_index,
    s_rcvop_wdata_top,
    s_rcvop_wdata_low,
    s_rcvop_wstrb,
    td_start,
    td_ctx
);

  `include "cw_rma_defs.vh"

  // Owed count width, wide enough for every slot given within the proof depth
  localparam integer OWED_W = 6;

  // Write data bits left free, which still reach every field, two base bits, eight bits of the
  // upper base and the size clamp
  localparam integer WDATA_LOW_W = 9;

  input wire clk;
  input wire rst_n;
  input wire s_slot_valid;
  input wire [CW_CTX_W-1:0] s_slot_ctx;
  input wire s_recb_valid;
  input wire [CW_CTX_W-1:0] s_recb_ctx;
  input wire s_rcvop_valid;
  input wire s_rcvop_write;
  input wire [CW_CTX_W-1:0] s_rcvop_ctx;
  input wire [CW_RCVOP_INDEX_W-1:0] s_rcvop_index;
  input wire s_rcvop_wdata_top;
  input wire [WDATA_LOW_W-1:0] s_rcvop_wdata_low;
  input wire [CW_REG_STRB_W-1:0] s_rcvop_wstrb;
  input wire td_start;
  input wire [CW_CTX_W-1:0] td_ctx;

  wire s_slot_ready;
  wire m_ans_valid;
  wire [CW_ERR_W-1:0] m_ans_code;
  wire [CW_ADDR_W-1:0] m_ans_addr;
  wire [CW_NE_SLOT_W-1:0] m_ans_slot;
  wire m_ans_phase;
  wire s_rcvop_ready;
  wire m_rcvop_valid;
  wire [CW_REG_DATA_W-1:0] m_rcvop_rdata;
  wire recv_full;
  wire [CW_REG_DATA_W-1:0] s_rcvop_wdata = {
    s_rcvop_wdata_top, {(CW_REG_DATA_W - WDATA_LOW_W - 1) {1'b0}}, s_rcvop_wdata_low
  };

  cw_rcv u_rcv (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_slot_valid (s_slot_valid),
      .s_slot_ready (s_slot_ready),
      .s_slot_ctx   (s_slot_ctx),
      .m_ans_valid  (m_ans_valid),
      .m_ans_code   (m_ans_code),
      .m_ans_addr   (m_ans_addr),
      .m_ans_slot   (m_ans_slot),
      .m_ans_phase  (m_ans_phase),
      .s_recb_valid (s_recb_valid),
      .s_recb_ctx   (s_recb_ctx),
      .s_rcvop_valid(s_rcvop_valid),
      .s_rcvop_ready(s_rcvop_ready),
      .s_rcvop_write(s_rcvop_write),
      .s_rcvop_ctx  (s_rcvop_ctx),
      .s_rcvop_index(s_rcvop_index),
      .s_rcvop_wdata(s_rcvop_wdata),
      .s_rcvop_wstrb(s_rcvop_wstrb),
      .m_rcvop_valid(m_rcvop_valid),
      .m_rcvop_rdata(m_rcvop_rdata),
      .td_start     (td_start),
      .td_ctx       (td_ctx),
      .recv_full    (recv_full)
  );

  // Start in reset
  reg start_reg = 1'b1;

  always @(posedge clk) begin
    start_reg <= 1'b0;
  end

  always @* begin
    if (start_reg) begin
      assume (!rst_n);
    end
  end

  // Follow each slot request to its answer
  wire ans_alloc = m_ans_valid && (m_ans_code == CW_ERR_NONE);

  reg [CW_CTX_W-1:0] slot_ctx_reg[0:2];

  always @(posedge clk) begin
    slot_ctx_reg[0] <= s_slot_ctx;
    slot_ctx_reg[1] <= slot_ctx_reg[0];
    slot_ctx_reg[2] <= slot_ctx_reg[1];
  end

  // Count the slots given and not yet reported per context
  reg [OWED_W-1:0] owed_reg[0:CW_NUM_CTX-1];
  integer ctx;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (ctx = 0; ctx < CW_NUM_CTX; ctx = ctx + 1) begin
        owed_reg[ctx] <= {OWED_W{1'b0}};
      end
    end else begin
      for (ctx = 0; ctx < CW_NUM_CTX; ctx = ctx + 1) begin
        owed_reg[ctx] <= owed_reg[ctx] +
            {{(OWED_W - 1) {1'b0}}, ans_alloc && (slot_ctx_reg[2] == ctx[CW_CTX_W-1:0])} -
            {{(OWED_W - 1) {1'b0}}, s_recb_valid && (s_recb_ctx == ctx[CW_CTX_W-1:0])};
      end
    end
  end

  // Report a record only for a slot that was given
  // Reports are otherwise free, up to one in every cycle, and slot requests and register
  // operations are not limited.
  always @* begin
    if (rst_n) begin
      assume (!s_recb_valid || (owed_reg[s_recb_ctx] != {OWED_W{1'b0}}));
    end
  end

endmodule
