// Completer response lane

module cw_cmp_resp (
    input wire clk,
    input wire rst_n,

    // Context state
    input wire [ 255:0] ctx_enable,
    input wire [2047:0] ctx_incarnation,

    // Response lane input from the ingress buffer
    input  wire         s_rsp_valid,
    output wire         s_rsp_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the header fields that name the origin operation are read.
    input  wire [255:0] s_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         s_rsp_head,
    input  wire         s_rsp_tail,
    input  wire         s_rsp_abort,

    // Events
    output wire        ack_rx,
    output wire        stale_drop,
    output wire        nack_rx_valid,
    output wire [ 3:0] nack_rx_code,
    output wire [ 7:0] nack_rx_ctx,
    output wire [11:0] nack_rx_node,
    output wire [ 2:0] nack_rx_cmd,
    output wire [47:0] nack_rx_addr
);

  `include "cw_rma_defs.vh"

  // Accept every beat once out of reset
  reg ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b0;
    end else begin
      ready_reg <= 1'b1;
    end
  end

  assign s_rsp_ready = ready_reg && rst_n;

  wire                     beat = s_rsp_valid && ready_reg;

  // Hold the header until the packet ends
  reg                      open_reg;
  reg  [CW_PKT_TYPE_W-1:0] type_reg;
  reg  [     CW_CTX_W-1:0] ctx_reg;
  reg  [     CW_INC_W-1:0] inc_reg;
  reg  [    CW_NODE_W-1:0] node_reg;
  reg  [     CW_CMD_W-1:0] cmd_reg;
  reg  [    CW_ADDR_W-1:0] addr_reg;
  reg  [     CW_ERR_W-1:0] err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
    end else if (beat) begin
      open_reg <= !s_rsp_tail;
    end
  end

  always @(posedge clk) begin
    if (beat && s_rsp_head) begin
      type_reg <= s_rsp_data[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W];
      ctx_reg  <= s_rsp_data[CW_HDR_DST_CTX_LSB+:CW_CTX_W];
      inc_reg  <= s_rsp_data[CW_HDR_INC_LSB+:CW_INC_W];
      node_reg <= s_rsp_data[CW_HDR_SRC_NODE_LSB+:CW_NODE_W];
      cmd_reg  <= s_rsp_data[CW_HDR_CMD_LSB+:CW_CMD_W];
      addr_reg <= s_rsp_data[CW_HDR_DST_ADDR_LSB+:CW_ADDR_W];
      err_reg  <= s_rsp_data[CW_HDR_ERR_LSB+:CW_ERR_W];
    end
  end

  // Close a packet at its tail, or as cut at a head inside it
  wire cut_end = beat && s_rsp_head && open_reg;
  wire tail_end = beat && s_rsp_tail && !s_rsp_head && open_reg;
  wire lone_end = beat && s_rsp_tail && s_rsp_head;

  reg event_valid_reg;
  reg event_drop_reg;
  reg [CW_PKT_TYPE_W-1:0] event_type_reg;
  reg [CW_CTX_W-1:0] event_ctx_reg;
  reg [CW_INC_W-1:0] event_inc_reg;
  reg [CW_NODE_W-1:0] event_node_reg;
  reg [CW_CMD_W-1:0] event_cmd_reg;
  reg [CW_ADDR_W-1:0] event_addr_reg;
  reg [CW_ERR_W-1:0] event_err_reg;

  // A one-beat packet is malformed and only counted, so its fields are not kept.
  always @(posedge clk) begin
    if (!rst_n) begin
      event_valid_reg <= 1'b0;
      event_drop_reg  <= 1'b0;
    end else begin
      event_valid_reg <= cut_end || tail_end || lone_end;
      event_drop_reg  <= cut_end || lone_end || (beat && s_rsp_abort);
    end
  end

  always @(posedge clk) begin
    if (tail_end) begin
      event_type_reg <= type_reg;
      event_ctx_reg  <= ctx_reg;
      event_inc_reg  <= inc_reg;
      event_node_reg <= node_reg;
      event_cmd_reg  <= cmd_reg;
      event_addr_reg <= addr_reg;
      event_err_reg  <= err_reg;
    end
  end

  // Check the origin context and its incarnation
  wire current = ctx_enable[event_ctx_reg] &&
      (ctx_incarnation[event_ctx_reg*CW_INC_W+:CW_INC_W] == event_inc_reg);
  wire accept = event_valid_reg && !event_drop_reg && current;
  wire is_ack = (event_type_reg == CW_PKT_ACK);
  wire is_nack = (event_type_reg == CW_PKT_NACK);

  reg ack_reg;
  reg nack_reg;
  reg stale_reg;
  reg [CW_ERR_W-1:0] code_reg;
  reg [CW_CTX_W-1:0] nack_ctx_reg;
  reg [CW_NODE_W-1:0] nack_node_reg;
  reg [CW_CMD_W-1:0] nack_cmd_reg;
  reg [CW_ADDR_W-1:0] nack_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg   <= 1'b0;
      nack_reg  <= 1'b0;
      stale_reg <= 1'b0;
    end else begin
      ack_reg   <= accept && is_ack;
      nack_reg  <= accept && is_nack;
      stale_reg <= event_valid_reg && !(accept && (is_ack || is_nack));
    end
  end

  always @(posedge clk) begin
    if (accept && is_nack) begin
      code_reg <= event_err_reg;
      nack_ctx_reg <= event_ctx_reg;
      nack_node_reg <= event_node_reg;
      nack_cmd_reg <= event_cmd_reg;
      nack_addr_reg <= event_addr_reg;
    end
  end

  assign ack_rx = ack_reg;
  assign stale_drop = stale_reg;
  assign nack_rx_valid = nack_reg;
  assign nack_rx_code = code_reg;
  assign nack_rx_ctx = nack_ctx_reg;
  assign nack_rx_node = nack_node_reg;
  assign nack_rx_cmd = nack_cmd_reg;
  assign nack_rx_addr = nack_addr_reg;

endmodule
