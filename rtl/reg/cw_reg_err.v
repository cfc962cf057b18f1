// Error counters and first error capture

module cw_reg_err #(
    parameter integer COUNTERS = 9,
    parameter integer COUNT_ADD_W = 2
) (
    clk,
    rst_n,
    count_add,
    count_clear,
    count_value,
    req_err_valid,
    req_err_code,
    req_err_ctx,
    req_err_node,
    req_err_cmd,
    req_err_addr,
    trk_err_valid,
    trk_err_code,
    trk_err_ctx,
    trk_err_node,
    trk_err_cmd,
    trk_err_addr,
    nack_rx_valid,
    nack_rx_code,
    nack_rx_ctx,
    nack_rx_node,
    nack_rx_cmd,
    nack_rx_addr,
    ntf_err_valid,
    ntf_err_ctx,
    ntf_err_cmd,
    ntf_err_addr,
    err_clear,
    err_info,
    err_node,
    err_addr_lo,
    err_addr_hi
);

  `include "cw_rma_defs.vh"

  // ERR_INFO reserved bits
  localparam integer INFO_PAD_W = CW_REG_DATA_W - 2 - CW_CMD_W - CW_CTX_W - CW_ERR_W;

  input wire clk;
  input wire rst_n;

  // Counter increments and clears
  input wire [COUNTERS*COUNT_ADD_W-1:0] count_add;
  input wire [COUNTERS-1:0] count_clear;
  output wire [COUNTERS*CW_REG_DATA_W-1:0] count_value;

  // Origin errors and received NACK
  input wire req_err_valid;
  input wire [CW_ERR_W-1:0] req_err_code;
  input wire [CW_CTX_W-1:0] req_err_ctx;
  input wire [CW_NODE_W-1:0] req_err_node;
  input wire [CW_CMD_W-1:0] req_err_cmd;
  input wire [CW_ADDR_W-1:0] req_err_addr;
  input wire trk_err_valid;
  input wire [CW_ERR_W-1:0] trk_err_code;
  input wire [CW_CTX_W-1:0] trk_err_ctx;
  input wire [CW_NODE_W-1:0] trk_err_node;
  input wire [CW_CMD_W-1:0] trk_err_cmd;
  input wire [CW_ADDR_W-1:0] trk_err_addr;
  input wire nack_rx_valid;
  input wire [CW_ERR_W-1:0] nack_rx_code;
  input wire [CW_CTX_W-1:0] nack_rx_ctx;
  input wire [CW_NODE_W-1:0] nack_rx_node;
  input wire [CW_CMD_W-1:0] nack_rx_cmd;
  input wire [CW_ADDR_W-1:0] nack_rx_addr;

  // Notification write errors
  input wire ntf_err_valid;
  input wire [CW_CTX_W-1:0] ntf_err_ctx;
  input wire [CW_CMD_W-1:0] ntf_err_cmd;
  input wire [CW_ADDR_W-1:0] ntf_err_addr;

  // First error registers
  input wire err_clear;
  output wire [CW_REG_DATA_W-1:0] err_info;
  output wire [CW_REG_DATA_W-1:0] err_node;
  output wire [CW_REG_DATA_W-1:0] err_addr_lo;
  output wire [CW_REG_DATA_W-1:0] err_addr_hi;

  reg [CW_REG_DATA_W-1:0] count_reg[0:COUNTERS-1];

  reg err_valid_reg;
  reg err_remote_reg;
  reg [CW_ERR_W-1:0] err_code_reg;
  reg [CW_CTX_W-1:0] err_ctx_reg;
  reg [CW_CMD_W-1:0] err_cmd_reg;
  reg [CW_NODE_W-1:0] err_node_reg;
  reg [CW_ADDR_W-1:0] err_addr_reg;

  // A clear and a new error in the same cycle capture the new error.
  wire err_held = err_valid_reg && !err_clear;
  wire origin_valid = req_err_valid || trk_err_valid;
  wire capture = !err_held && (origin_valid || nack_rx_valid || ntf_err_valid);
  wire remote = !origin_valid && nack_rx_valid;

  // Pick the requester, tracker, NACK, then notification write
  reg [CW_ERR_W-1:0] pick_code;
  reg [CW_CTX_W-1:0] pick_ctx;
  reg [CW_CMD_W-1:0] pick_cmd;
  reg [CW_NODE_W-1:0] pick_node;
  reg [CW_ADDR_W-1:0] pick_addr;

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
    end else if (nack_rx_valid) begin
      pick_code = nack_rx_code;
      pick_ctx  = nack_rx_ctx;
      pick_cmd  = nack_rx_cmd;
      pick_node = nack_rx_node;
      pick_addr = nack_rx_addr;
    end else begin
      pick_code = CW_ERR_NTF_WRITE;
      pick_ctx  = ntf_err_ctx;
      pick_cmd  = ntf_err_cmd;
      pick_node = {CW_NODE_W{1'b0}};
      pick_addr = ntf_err_addr;
    end
  end

  genvar g;
  generate
    for (g = 0; g < COUNTERS; g = g + 1) begin : g_count
      assign count_value[g*CW_REG_DATA_W+:CW_REG_DATA_W] = count_reg[g];

      wire [COUNT_ADD_W-1:0] add = count_add[g*COUNT_ADD_W+:COUNT_ADD_W];
      wire [CW_REG_DATA_W:0] sum =
          {1'b0, count_reg[g]} + {{(CW_REG_DATA_W + 1 - COUNT_ADD_W) {1'b0}}, add};

      // Count up to saturation
      // A clear keeps events of the same cycle.
      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg[g] <= {CW_REG_DATA_W{1'b0}};
        end else if (count_clear[g]) begin
          count_reg[g] <= {{(CW_REG_DATA_W - COUNT_ADD_W) {1'b0}}, add};
        end else if (sum[CW_REG_DATA_W]) begin
          count_reg[g] <= {CW_REG_DATA_W{1'b1}};
        end else begin
          count_reg[g] <= sum[CW_REG_DATA_W-1:0];
        end
      end
    end
  endgenerate

  assign err_info = {
    err_valid_reg, {INFO_PAD_W{1'b0}}, err_remote_reg, err_cmd_reg, err_ctx_reg, err_code_reg
  };
  assign err_node = {{(CW_REG_DATA_W - CW_NODE_W) {1'b0}}, err_node_reg};
  assign err_addr_lo = err_addr_reg[CW_REG_DATA_W-1:0];
  assign err_addr_hi = {
    {(2 * CW_REG_DATA_W - CW_ADDR_W) {1'b0}}, err_addr_reg[CW_ADDR_W-1:CW_REG_DATA_W]
  };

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
      err_remote_reg <= remote;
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
