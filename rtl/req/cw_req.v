// Requester

module cw_req (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire [  11:0] node_id,
    input wire [ 255:0] ctx_priv,
    input wire [2047:0] ctx_incarnation,

    // Commands
    input  wire         s_cmd_valid,
    output wire         s_cmd_ready,
    input  wire [164:0] s_cmd_data,

    // Payload reads
    output wire        m_rd_valid,
    input  wire        m_rd_ready,
    output wire [47:0] m_rd_addr,
    output wire [ 7:0] m_rd_len,
    output wire [ 7:0] m_rd_tag,
    input  wire         s_rd_valid,
    input  wire [255:0] s_rd_data,
    input  wire [  1:0] s_rd_resp,
    input  wire         s_rd_last,
    input  wire [  7:0] s_rd_tag,

    // Request VC packets
    output wire         m_pkt_valid,
    input  wire         m_pkt_ready,
    output wire [255:0] m_pkt_data,
    output wire         m_pkt_head,
    output wire         m_pkt_tail,
    output wire         m_pkt_abort,

    // Errors found at the origin
    output wire        err_valid,
    output wire [ 3:0] err_code,
    output wire [ 7:0] err_ctx,
    output wire [11:0] err_node,
    output wire [ 2:0] err_cmd,
    output wire [47:0] err_addr
);
endmodule
