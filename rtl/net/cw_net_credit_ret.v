// Ingress credit return

module cw_net_credit_ret #(
    parameter integer REQ_FLITS = 64,
    parameter integer RSP_FLITS = 16
) (
    clk,
    rst_n,
    req_read_free,
    req_drop_free,
    rsp_read_free,
    rsp_drop_free,
    m_credit_valid,
    m_credit_vc
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire req_read_free;
  input wire req_drop_free;
  input wire rsp_read_free;
  input wire rsp_drop_free;

  output wire m_credit_valid;
  output wire m_credit_vc;

  localparam integer REQ_COUNT_W = $clog2(REQ_FLITS + 1);
  localparam integer RSP_COUNT_W = $clog2(RSP_FLITS + 1);

  reg  [REQ_COUNT_W-1:0] req_pending_reg;
  reg  [RSP_COUNT_W-1:0] rsp_pending_reg;
  reg  [REQ_COUNT_W-1:0] req_pending_next;
  reg  [RSP_COUNT_W-1:0] rsp_pending_next;
  reg                    credit_valid_reg;
  reg                    credit_vc_reg;

  wire                   req_has;
  wire                   rsp_has;
  wire                   send;
  wire                   send_rsp;

  // Alternate VCs when both owe
  assign req_has = (req_pending_reg != {REQ_COUNT_W{1'b0}}) || req_read_free || req_drop_free;
  assign rsp_has = (rsp_pending_reg != {RSP_COUNT_W{1'b0}}) || rsp_read_free || rsp_drop_free;
  assign send_rsp = rsp_has && (!req_has || (credit_vc_reg == CW_VC_REQ));
  assign send = req_has || rsp_has;

  // Queue waiting credits
  always @(*) begin
    req_pending_next = req_pending_reg + {{(REQ_COUNT_W - 1) {1'b0}}, req_read_free} +
        {{(REQ_COUNT_W - 1) {1'b0}}, req_drop_free};
    rsp_pending_next = rsp_pending_reg + {{(RSP_COUNT_W - 1) {1'b0}}, rsp_read_free} +
        {{(RSP_COUNT_W - 1) {1'b0}}, rsp_drop_free};
    if (send && !send_rsp) begin
      req_pending_next = req_pending_next - 1'b1;
    end
    if (send && send_rsp) begin
      rsp_pending_next = rsp_pending_next - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      req_pending_reg  <= {REQ_COUNT_W{1'b0}};
      rsp_pending_reg  <= {RSP_COUNT_W{1'b0}};
      credit_valid_reg <= 1'b0;
      credit_vc_reg    <= CW_VC_REQ;
    end else begin
      req_pending_reg  <= req_pending_next;
      rsp_pending_reg  <= rsp_pending_next;
      credit_valid_reg <= send;
      if (send) begin
        credit_vc_reg <= send_rsp;
      end
    end
  end

  // Gate the credit pin with reset to avoid sending a credit in the first reset cycle, before
  // the register is cleared.
  assign m_credit_valid = credit_valid_reg && rst_n;
  assign m_credit_vc    = credit_vc_reg;

endmodule
