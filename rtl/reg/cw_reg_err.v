// Error counters and first error capture

module cw_reg_err #(
    parameter integer COUNTERS = 9,
    parameter integer COUNT_ADD_W = 2
) (
    input wire clk,
    input wire rst_n,

    // Counter increments and clears, one field per counter
    input  wire [COUNTERS*COUNT_ADD_W-1:0] count_add,
    input  wire [   COUNTERS-1:0] count_clear,
    output wire [COUNTERS*32-1:0] count_value,

    // Origin errors and received NACK
    input wire        req_err_valid,
    input wire [ 3:0] req_err_code,
    input wire [ 7:0] req_err_ctx,
    input wire [11:0] req_err_node,
    input wire [ 2:0] req_err_cmd,
    input wire [47:0] req_err_addr,
    input wire        trk_err_valid,
    input wire [ 3:0] trk_err_code,
    input wire [ 7:0] trk_err_ctx,
    input wire [11:0] trk_err_node,
    input wire [ 2:0] trk_err_cmd,
    input wire [47:0] trk_err_addr,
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

  reg  [         31:0] count_reg                                             [0:COUNTERS-1];

  reg                  err_valid_reg;
  reg                  err_remote_reg;
  reg  [ CW_ERR_W-1:0] err_code_reg;
  reg  [ CW_CTX_W-1:0] err_ctx_reg;
  reg  [ CW_CMD_W-1:0] err_cmd_reg;
  reg  [CW_NODE_W-1:0] err_node_reg;
  reg  [CW_ADDR_W-1:0] err_addr_reg;

  // A clear and a new error in one cycle capture the new error
  wire                 err_held = err_valid_reg && !err_clear;
  wire                 local_valid = req_err_valid || trk_err_valid;
  wire                 capture = !err_held && (local_valid || nack_rx_valid);

  // Pick one source, the requester first, then the tracker, then a NACK
  reg  [ CW_ERR_W-1:0] pick_code;
  reg  [ CW_CTX_W-1:0] pick_ctx;
  reg  [ CW_CMD_W-1:0] pick_cmd;
  reg  [CW_NODE_W-1:0] pick_node;
  reg  [CW_ADDR_W-1:0] pick_addr;

  always @(*) begin
    if (req_err_valid) begin
      pick_code = req_err_code;
      pick_ctx  = req_err_ctx;
      pick_cmd  = req_err_cmd;
      pick_node = req_err_node;
      pick_addr = req_err_addr;
    end else if (trk_err_valid) begin
      pick_code = trk_err_code;
      pick_ctx  = trk_err_ctx;
      pick_cmd  = trk_err_cmd;
      pick_node = trk_err_node;
      pick_addr = trk_err_addr;
    end else begin
      pick_code = nack_rx_code;
      pick_ctx  = nack_rx_ctx;
      pick_cmd  = nack_rx_cmd;
      pick_node = nack_rx_node;
      pick_addr = nack_rx_addr;
    end
  end

  genvar g;
  generate
    for (g = 0; g < COUNTERS; g = g + 1) begin : g_count
      assign count_value[g*32+:32] = count_reg[g];

      wire [COUNT_ADD_W-1:0] add = count_add[g*COUNT_ADD_W+:COUNT_ADD_W];
      wire [32:0] sum = {1'b0, count_reg[g]} + {{(33 - COUNT_ADD_W) {1'b0}}, add};

      // Count up to saturation, a clear keeps same-cycle events
      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg[g] <= 32'h0;
        end else if (count_clear[g]) begin
          count_reg[g] <= {{(32 - COUNT_ADD_W) {1'b0}}, add};
        end else if (sum[32]) begin
          count_reg[g] <= 32'hffff_ffff;
        end else begin
          count_reg[g] <= sum[31:0];
        end
      end
    end
  endgenerate

  assign err_info = {err_valid_reg, 15'h0, err_remote_reg, err_cmd_reg, err_ctx_reg, err_code_reg};
  assign err_node = {{(32 - CW_NODE_W) {1'b0}}, err_node_reg};
  assign err_addr_lo = err_addr_reg[31:0];
  assign err_addr_hi = {{(64 - CW_ADDR_W) {1'b0}}, err_addr_reg[CW_ADDR_W-1:32]};

  // Hold the first error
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
      err_remote_reg <= !local_valid;
      err_code_reg   <= pick_code;
      err_ctx_reg    <= pick_ctx;
      err_cmd_reg    <= pick_cmd;
      err_node_reg   <= pick_node;
      err_addr_reg   <= pick_addr;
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
