// Network port

module cw_net #(
    parameter integer PARTNER_REQ_FLITS = 64,
    parameter integer PARTNER_RSP_FLITS = 16
) (
    input wire clk,
    input wire rst_n,

    // Egress pins
    output wire         m_net_valid,
    output wire [255:0] m_net_data,
    output wire         m_net_vc,
    output wire         m_net_head,
    output wire         m_net_tail,
    output wire         m_net_abort,
    input  wire         s_net_credit_valid,
    input  wire         s_net_credit_vc,

    // Ingress pins
    input  wire         s_net_valid,
    input  wire [255:0] s_net_data,
    input  wire         s_net_vc,
    input  wire         s_net_head,
    input  wire         s_net_tail,
    input  wire         s_net_abort,
    output wire         m_net_credit_valid,
    output wire         m_net_credit_vc,

    // Request VC source: requester
    input  wire         s_req_valid,
    output wire         s_req_ready,
    input  wire [255:0] s_req_data,
    input  wire         s_req_head,
    input  wire         s_req_tail,
    input  wire         s_req_abort,

    // Response VC source: completer
    input  wire         s_cmp_valid,
    output wire         s_cmp_ready,
    input  wire [255:0] s_cmp_data,
    input  wire         s_cmp_head,
    input  wire         s_cmp_tail,
    input  wire         s_cmp_abort,

    // Response VC source: responder
    input  wire         s_rsp_valid,
    output wire         s_rsp_ready,
    input  wire [255:0] s_rsp_data,
    input  wire         s_rsp_head,
    input  wire         s_rsp_tail,
    input  wire         s_rsp_abort,

    // Request VC beats as they are written into the buffer
    output wire         mon_req_valid,
    output wire [255:0] mon_req_data,
    output wire         mon_req_head,
    output wire         mon_req_tail,
    output wire         mon_req_abort,

    // Request VC to the completer request lane (put types)
    output wire         m_cmpreq_valid,
    input  wire         m_cmpreq_ready,
    output wire [255:0] m_cmpreq_data,
    output wire         m_cmpreq_head,
    output wire         m_cmpreq_tail,
    output wire         m_cmpreq_abort,

    // Request VC to the responder (get and atomic requests)
    output wire         m_rspreq_valid,
    input  wire         m_rspreq_ready,
    output wire [255:0] m_rspreq_data,
    output wire         m_rspreq_head,
    output wire         m_rspreq_tail,
    output wire         m_rspreq_abort,

    // Response VC to the completer response lane
    output wire         m_cmprsp_valid,
    input  wire         m_cmprsp_ready,
    output wire [255:0] m_cmprsp_data,
    output wire         m_cmprsp_head,
    output wire         m_cmprsp_tail,
    output wire         m_cmprsp_abort,

    // Packet received cut or aborted, one pulse each
    output wire abort_rx
);
endmodule
