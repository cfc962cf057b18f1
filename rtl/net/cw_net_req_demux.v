// Request VC demux

module cw_net_req_demux (
    clk,
    rst_n,
    s_valid,
    s_ready,
    s_data,
    s_head,
    s_tail,
    s_abort,
    m_cmp_valid,
    m_cmp_ready,
    m_cmp_data,
    m_cmp_head,
    m_cmp_tail,
    m_cmp_abort,
    m_rsp_valid,
    m_rsp_ready,
    m_rsp_data,
    m_rsp_head,
    m_rsp_tail,
    m_rsp_abort,
    discard
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire s_valid;
  output wire s_ready;
  input wire [CW_BEAT_W-1:0] s_data;
  input wire s_head;
  input wire s_tail;
  input wire s_abort;

  output wire m_cmp_valid;
  input wire m_cmp_ready;
  output wire [CW_BEAT_W-1:0] m_cmp_data;
  output wire m_cmp_head;
  output wire m_cmp_tail;
  output wire m_cmp_abort;

  output wire m_rsp_valid;
  input wire m_rsp_ready;
  output wire [CW_BEAT_W-1:0] m_rsp_data;
  output wire m_rsp_head;
  output wire m_rsp_tail;
  output wire m_rsp_abort;

  output wire discard;

  localparam integer ROUTE_W = 2;
  localparam [ROUTE_W-1:0] ROUTE_IDLE = 2'd0;
  localparam [ROUTE_W-1:0] ROUTE_CMP = 2'd1;
  localparam [ROUTE_W-1:0] ROUTE_RSP = 2'd2;
  localparam [ROUTE_W-1:0] ROUTE_UNKNOWN = 2'd3;

  reg  [      ROUTE_W-1:0] route_reg;
  reg                      discard_reg;
  wire [CW_PKT_TYPE_W-1:0] packet_type;
  reg  [      ROUTE_W-1:0] head_route;
  wire [      ROUTE_W-1:0] route;
  wire                     pop;

  // Route by packet type
  assign packet_type = s_data[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W];

  always @(*) begin
    case (packet_type)
      CW_PKT_PUT, CW_PKT_IMM_PUT, CW_PKT_NTF_PUT, CW_PKT_SEND: head_route = ROUTE_CMP;
      CW_PKT_GET_REQ, CW_PKT_AMO_REQ: head_route = ROUTE_RSP;
      default: head_route = ROUTE_UNKNOWN;
    endcase
  end

  // Drop any other packet whole, and any beat outside a packet. The completer counts only
  // beats of open put-type packets as they are buffered, so it must be given exactly those.
  assign route = s_head ? head_route : route_reg;
  assign pop   = s_valid && s_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      route_reg <= ROUTE_IDLE;
    end else if (pop) begin
      route_reg <= s_tail ? ROUTE_IDLE : route;
    end
  end

  assign s_ready = (route == ROUTE_CMP) ? m_cmp_ready : (route == ROUTE_RSP) ? m_rsp_ready : rst_n;

  // Count unknown-type drops
  // Only a clean tail raises the pulse here because the ingress front end already counts a
  // cut packet.
  always @(posedge clk) begin
    if (!rst_n) begin
      discard_reg <= 1'b0;
    end else begin
      discard_reg <= pop && (route == ROUTE_UNKNOWN) && s_tail && !s_abort;
    end
  end

  assign m_cmp_valid = s_valid && (route == ROUTE_CMP);
  assign m_cmp_data  = s_data;
  assign m_cmp_head  = s_head && (route == ROUTE_CMP);
  assign m_cmp_tail  = s_tail && (route == ROUTE_CMP);
  assign m_cmp_abort = s_abort && (route == ROUTE_CMP);

  assign m_rsp_valid = s_valid && (route == ROUTE_RSP);
  assign m_rsp_data  = s_data;
  assign m_rsp_head  = s_head && (route == ROUTE_RSP);
  assign m_rsp_tail  = s_tail && (route == ROUTE_RSP);
  assign m_rsp_abort = s_abort && (route == ROUTE_RSP);

  assign discard     = discard_reg;

endmodule
