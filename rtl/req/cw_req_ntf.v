// Requester notification queue

module cw_req_ntf (
    clk,
    rst_n,
    s_valid,
    s_ready,
    s_marker,
    s_wait,
    s_ctx,
    s_irq,
    s_entry,
    tail_done,
    m_ntf_valid,
    m_ntf_ready,
    m_ntf_ctx,
    m_ntf_irq,
    m_ntf_entry,
    marker_done
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  // Requests in command order
  input wire s_valid;
  output wire s_ready;
  input wire s_marker;
  input wire s_wait;
  input wire [CW_CTX_W-1:0] s_ctx;
  input wire s_irq;
  input wire [CW_NE_BODY_W-1:0] s_entry;

  // Packet tail sent
  input wire tail_done;

  // Notification engine
  output wire m_ntf_valid;
  input wire m_ntf_ready;
  output wire [CW_CTX_W-1:0] m_ntf_ctx;
  output wire m_ntf_irq;
  output wire [CW_NE_W-1:0] m_ntf_entry;

  output wire marker_done;

  localparam integer DEPTH = 4;
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam integer ITEM_W = CW_NE_BODY_W + CW_CTX_W + 3;
  localparam integer CREDIT_W = 4;

  wire                head_valid;
  wire [  ITEM_W-1:0] head;
  wire                head_pop;
  wire [ COUNT_W-1:0] count_unused;

  reg  [CREDIT_W-1:0] credit_reg;
  reg                 marker_done_reg;

  cw_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data ({s_marker, s_wait, s_irq, s_ctx, s_entry}),
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data (head),
      .count  (count_unused)
  );

  wire head_marker = head[ITEM_W-1];
  wire head_wait = head[ITEM_W-2];
  wire head_irq = head[ITEM_W-3];
  wire [CW_CTX_W-1:0] head_ctx = head[CW_NE_BODY_W+:CW_CTX_W];
  wire [CW_NE_BODY_W-1:0] head_body = head[CW_NE_BODY_W-1:0];

  // Wait for the packet tail
  wire released = !head_wait || (credit_reg != {CREDIT_W{1'b0}});
  wire marker_pop = head_valid && head_marker;

  assign m_ntf_valid = head_valid && !head_marker && released;
  assign head_pop = (m_ntf_valid && m_ntf_ready) || marker_pop;

  // Count tails sent early
  wire credit_use = m_ntf_valid && m_ntf_ready && head_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg      <= {CREDIT_W{1'b0}};
      marker_done_reg <= 1'b0;
    end else begin
      if (tail_done && !credit_use) begin
        credit_reg <= credit_reg + 1'b1;
      end else if (credit_use && !tail_done) begin
        credit_reg <= credit_reg - 1'b1;
      end
      marker_done_reg <= marker_pop;
    end
  end

  assign m_ntf_ctx   = head_ctx;
  assign m_ntf_irq   = head_irq;
  assign m_ntf_entry = {{(CW_NE_W - CW_NE_BODY_W) {1'b0}}, head_body};
  assign marker_done = marker_done_reg;

endmodule
