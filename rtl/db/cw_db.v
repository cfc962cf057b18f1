// Doorbell decoder

module cw_db #(
    parameter integer DB_ID_W = 8,
    parameter [7:0] SUPPORTED_CMDS = 8'b0111_1111,
    parameter XLAT_PRESENT = 1'b1
) (
    input wire clk,
    input wire rst_n,

    // Doorbell AXI4 slave
    input  wire [DB_ID_W-1:0] s_db_awid,
    input  wire [       47:0] s_db_awaddr,
    input  wire [        7:0] s_db_awlen,
    input  wire [        2:0] s_db_awsize,
    input  wire [        1:0] s_db_awburst,
    input  wire               s_db_awvalid,
    output wire               s_db_awready,
    input  wire [      255:0] s_db_wdata,
    input  wire [       31:0] s_db_wstrb,
    input  wire               s_db_wlast,
    input  wire               s_db_wvalid,
    output wire               s_db_wready,
    output wire [DB_ID_W-1:0] s_db_bid,
    output wire [        1:0] s_db_bresp,
    output wire               s_db_bvalid,
    input  wire               s_db_bready,
    input  wire [DB_ID_W-1:0] s_db_arid,
    input  wire [       47:0] s_db_araddr,
    input  wire [        7:0] s_db_arlen,
    input  wire [        2:0] s_db_arsize,
    input  wire [        1:0] s_db_arburst,
    input  wire               s_db_arvalid,
    output wire               s_db_arready,
    output wire [DB_ID_W-1:0] s_db_rid,
    output wire [      255:0] s_db_rdata,
    output wire [        1:0] s_db_rresp,
    output wire               s_db_rlast,
    output wire               s_db_rvalid,
    input  wire               s_db_rready,

    // Context flags
    input wire         global_enable,
    input wire [255:0] ctx_enable,
    input wire [255:0] ctx_priv,
    input wire [255:0] ctx_teardown,

    // Command queue slot reservation and push
    input  wire         cmdq_space,
    output wire         cmdq_reserve,
    output wire         cmdq_release,
    output wire         m_cmd_valid,
    output wire [164:0] m_cmd_data,

    // Rejected doorbell, one pulse each
    output wire reject
);
endmodule
