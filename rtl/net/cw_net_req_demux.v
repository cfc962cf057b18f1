// Request VC demux

module cw_net_req_demux (
    input wire clk,
    input wire rst_n,

    input  wire         s_valid,
    output wire         s_ready,
    input  wire [255:0] s_data,
    input  wire         s_head,
    input  wire         s_tail,
    input  wire         s_abort,

    output wire         m_cmp_valid,
    input  wire         m_cmp_ready,
    output wire [255:0] m_cmp_data,
    output wire         m_cmp_head,
    output wire         m_cmp_tail,
    output wire         m_cmp_abort,

    output wire         m_rsp_valid,
    input  wire         m_rsp_ready,
    output wire [255:0] m_rsp_data,
    output wire         m_rsp_head,
    output wire         m_rsp_tail,
    output wire         m_rsp_abort
);

  `include "cw_rma_defs.vh"

  reg                      to_rsp_reg;
  wire [CW_PKT_TYPE_W-1:0] packet_type;
  wire                     head_to_rsp;
  wire                     to_rsp;

  // Route get and atomic requests to the responder, the rest to the completer
  assign packet_type = s_data[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W];
  assign head_to_rsp = (packet_type == CW_PKT_GET_REQ) || (packet_type == CW_PKT_AMO_REQ);
  assign to_rsp = s_head ? head_to_rsp : to_rsp_reg;

  // Keep the route until the next head beat
  always @(posedge clk) begin
    if (!rst_n) begin
      to_rsp_reg <= 1'b0;
    end else if (s_valid && s_ready && s_head) begin
      to_rsp_reg <= head_to_rsp;
    end
  end

  assign s_ready     = to_rsp ? m_rsp_ready : m_cmp_ready;

  assign m_cmp_valid = s_valid && !to_rsp;
  assign m_cmp_data  = s_data;
  assign m_cmp_head  = s_head && !to_rsp;
  assign m_cmp_tail  = s_tail && !to_rsp;
  assign m_cmp_abort = s_abort && !to_rsp;

  assign m_rsp_valid = s_valid && to_rsp;
  assign m_rsp_data  = s_data;
  assign m_rsp_head  = s_head && to_rsp;
  assign m_rsp_tail  = s_tail && to_rsp;
  assign m_rsp_abort = s_abort && to_rsp;

endmodule
