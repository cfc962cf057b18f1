// Error counters and first error capture

module cw_reg_err #(
    parameter integer COUNTERS = 9
) (
    input wire clk,
    input wire rst_n,

    // Counter events and clears, one bit per counter
    input  wire [   COUNTERS-1:0] count_event,
    input  wire [   COUNTERS-1:0] count_clear,
    output wire [COUNTERS*32-1:0] count_value,

    // Origin error and received NACK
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

    // First error registers
    input  wire        err_clear,
    output wire [31:0] err_info,
    output wire [31:0] err_node,
    output wire [31:0] err_addr_lo,
    output wire [31:0] err_addr_hi
);

  `include "cw_rma_defs.vh"

  reg  [         31:0] count_reg                                               [0:COUNTERS-1];

  reg                  err_valid_reg;
  reg                  err_remote_reg;
  reg  [ CW_ERR_W-1:0] err_code_reg;
  reg  [ CW_CTX_W-1:0] err_ctx_reg;
  reg  [ CW_CMD_W-1:0] err_cmd_reg;
  reg  [CW_NODE_W-1:0] err_node_reg;
  reg  [CW_ADDR_W-1:0] err_addr_reg;

  // A clear and a new error in one cycle capture the new error
  wire                 err_held = err_valid_reg && !err_clear;
  wire                 capture = !err_held && (req_err_valid || nack_rx_valid);

  genvar g;
  generate
    for (g = 0; g < COUNTERS; g = g + 1) begin : g_count
      assign count_value[g*32+:32] = count_reg[g];

      // Count up to saturation, a clear keeps a same-cycle event
      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg[g] <= 32'h0;
        end else if (count_clear[g]) begin
          count_reg[g] <= {31'h0, count_event[g]};
        end else if (count_event[g] && (count_reg[g] != 32'hffff_ffff)) begin
          count_reg[g] <= count_reg[g] + 1'b1;
        end
      end
    end
  endgenerate

  assign err_info = {err_valid_reg, 15'h0, err_remote_reg, err_cmd_reg, err_ctx_reg, err_code_reg};
  assign err_node = {{(32 - CW_NODE_W) {1'b0}}, err_node_reg};
  assign err_addr_lo = err_addr_reg[31:0];
  assign err_addr_hi = {{(64 - CW_ADDR_W) {1'b0}}, err_addr_reg[CW_ADDR_W-1:32]};

  // Hold the first error, the origin error wins a tie
  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg  <= 1'b0;
      err_remote_reg <= 1'b0;
      err_code_reg   <= {CW_ERR_W{1'b0}};
      err_ctx_reg    <= {CW_CTX_W{1'b0}};
      err_cmd_reg    <= {CW_CMD_W{1'b0}};
      err_node_reg   <= {CW_NODE_W{1'b0}};
      err_addr_reg   <= {CW_ADDR_W{1'b0}};
    end else if (capture) begin
      err_valid_reg  <= 1'b1;
      err_remote_reg <= !req_err_valid;
      err_code_reg   <= req_err_valid ? req_err_code : nack_rx_code;
      err_ctx_reg    <= req_err_valid ? req_err_ctx : nack_rx_ctx;
      err_cmd_reg    <= req_err_valid ? req_err_cmd : nack_rx_cmd;
      err_node_reg   <= req_err_valid ? req_err_node : nack_rx_node;
      err_addr_reg   <= req_err_valid ? req_err_addr : nack_rx_addr;
    end else if (err_clear) begin
      err_valid_reg  <= 1'b0;
      err_remote_reg <= 1'b0;
      err_code_reg   <= {CW_ERR_W{1'b0}};
      err_ctx_reg    <= {CW_CTX_W{1'b0}};
      err_cmd_reg    <= {CW_CMD_W{1'b0}};
      err_node_reg   <= {CW_NODE_W{1'b0}};
      err_addr_reg   <= {CW_ADDR_W{1'b0}};
    end
  end

endmodule
