// Register file and context control

module cw_reg (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    input  wire [15:0] s_reg_awaddr,
    input  wire        s_reg_awvalid,
    output wire        s_reg_awready,
    input  wire [31:0] s_reg_wdata,
    input  wire [ 3:0] s_reg_wstrb,
    input  wire        s_reg_wvalid,
    output wire        s_reg_wready,
    output wire [ 1:0] s_reg_bresp,
    output wire        s_reg_bvalid,
    input  wire        s_reg_bready,
    input  wire [15:0] s_reg_araddr,
    input  wire        s_reg_arvalid,
    output wire        s_reg_arready,
    output wire [31:0] s_reg_rdata,
    output wire [ 1:0] s_reg_rresp,
    output wire        s_reg_rvalid,
    input  wire        s_reg_rready,

    // Configuration and context state
    output wire [  11:0] node_id,
    output wire          global_enable,
    output wire [ 255:0] ctx_enable,
    output wire [ 255:0] ctx_priv,
    output wire [ 255:0] ctx_teardown,
    output wire [2047:0] ctx_incarnation,

    // Events
    input wire        db_reject,
    input wire        req_err_valid,
    input wire [ 3:0] req_err_code,
    input wire [ 7:0] req_err_ctx,
    input wire [11:0] req_err_node,
    input wire [ 2:0] req_err_cmd,
    input wire [47:0] req_err_addr,
    input wire        nack_rx_valid,
    input wire [ 3:0] nack_rx_code,
    input wire [ 7:0] nack_rx_ctx,
    input wire [11:0] nack_rx_node,
    input wire [ 2:0] nack_rx_cmd,
    input wire [47:0] nack_rx_addr,
    input wire        nack_tx,
    input wire        ack_rx,
    input wire        stale_drop,
    input wire        abort_rx
);
endmodule
