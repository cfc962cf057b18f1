// Completer

module cw_cmp (
    input wire clk,
    input wire rst_n,

    // Configuration and context state
    input wire [  11:0] node_id,
    input wire          global_enable,
    input wire [ 255:0] ctx_enable,
    input wire [ 255:0] ctx_priv,
    input wire [2047:0] ctx_incarnation,

    // Request VC beats as they are written into the ingress buffer
    input wire         mon_req_valid,
    input wire [255:0] mon_req_data,
    input wire         mon_req_head,
    input wire         mon_req_tail,
    input wire         mon_req_abort,

    // Request lane input from the ingress buffer
    input  wire         s_req_valid,
    output wire         s_req_ready,
    input  wire [255:0] s_req_data,
    input  wire         s_req_head,
    input  wire         s_req_tail,
    input  wire         s_req_abort,

    // Response lane input from the ingress buffer
    input  wire         s_rsp_valid,
    output wire         s_rsp_ready,
    input  wire [255:0] s_rsp_data,
    input  wire         s_rsp_head,
    input  wire         s_rsp_tail,
    input  wire         s_rsp_abort,

    // Request lane memory writes
    output wire         m_wr_awvalid,
    input  wire         m_wr_awready,
    output wire [ 47:0] m_wr_awaddr,
    output wire [  7:0] m_wr_awlen,
    output wire [  3:0] m_wr_awid,
    output wire         m_wr_wvalid,
    input  wire         m_wr_wready,
    output wire [255:0] m_wr_wdata,
    output wire [ 31:0] m_wr_wstrb,
    output wire         m_wr_wlast,
    input  wire         s_wr_bvalid,
    input  wire [  3:0] s_wr_bid,
    input  wire [  1:0] s_wr_bresp,

    // Response VC packets (ACK and NACK)
    output wire         m_pkt_valid,
    input  wire         m_pkt_ready,
    output wire [255:0] m_pkt_data,
    output wire         m_pkt_head,
    output wire         m_pkt_tail,
    output wire         m_pkt_abort,

    // Events
    output wire        nack_tx,
    output wire        ack_rx,
    output wire        stale_drop,
    output wire        nack_rx_valid,
    output wire [ 3:0] nack_rx_code,
    output wire [ 7:0] nack_rx_ctx,
    output wire [11:0] nack_rx_node,
    output wire [ 2:0] nack_rx_cmd,
    output wire [47:0] nack_rx_addr
);
endmodule
