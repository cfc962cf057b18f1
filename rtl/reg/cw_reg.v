// Register file and context control

module cw_reg (
    clk,
    rst_n,
    s_reg_awaddr,
    s_reg_awvalid,
    s_reg_awready,
    s_reg_wdata,
    s_reg_wstrb,
    s_reg_wvalid,
    s_reg_wready,
    s_reg_bresp,
    s_reg_bvalid,
    s_reg_bready,
    s_reg_araddr,
    s_reg_arvalid,
    s_reg_arready,
    s_reg_rdata,
    s_reg_rresp,
    s_reg_rvalid,
    s_reg_rready,
    node_id,
    global_enable,
    ctx_enable,
    ctx_priv,
    ctx_teardown,
    ctx_incarnation,
    timeout,
    db_reject,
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
    nack_tx,
    rsp_nack_tx,
    late_drop,
    ack_rx,
    stale_drop,
    abort_rx
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  // AXI4-Lite slave
  input wire [15:0] s_reg_awaddr;
  input wire s_reg_awvalid;
  output wire s_reg_awready;
  input wire [31:0] s_reg_wdata;
  input wire [3:0] s_reg_wstrb;
  input wire s_reg_wvalid;
  output wire s_reg_wready;
  output wire [1:0] s_reg_bresp;
  output wire s_reg_bvalid;
  input wire s_reg_bready;
  input wire [15:0] s_reg_araddr;
  input wire s_reg_arvalid;
  output wire s_reg_arready;
  output wire [31:0] s_reg_rdata;
  output wire [1:0] s_reg_rresp;
  output wire s_reg_rvalid;
  input wire s_reg_rready;

  // Configuration and context state
  output wire [CW_NODE_W-1:0] node_id;
  output wire global_enable;
  output wire [CW_NUM_CTX-1:0] ctx_enable;
  output wire [CW_NUM_CTX-1:0] ctx_priv;
  output wire [CW_NUM_CTX-1:0] ctx_teardown;
  output wire [CW_NUM_CTX*CW_INC_W-1:0] ctx_incarnation;
  output wire [CW_TMO_W-1:0] timeout;

  // Events
  input wire db_reject;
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
  input wire nack_tx;
  input wire rsp_nack_tx;
  input wire late_drop;
  input wire ack_rx;
  input wire stale_drop;
  input wire abort_rx;

  // Register offsets, as in the software header
  localparam [15:0] REG_ID = 16'h0000;
  localparam [15:0] REG_CTRL = 16'h0004;
  localparam [15:0] REG_NODE_ID = 16'h0008;
  localparam [15:0] REG_STATUS = 16'h000c;
  localparam [15:0] REG_TIMEOUT = 16'h0010;
  localparam [15:0] REG_TT_BASE_LO = 16'h0020;
  localparam [15:0] REG_TT_BASE_HI = 16'h0024;
  localparam [15:0] REG_TT_SIZE = 16'h0028;
  localparam [15:0] REG_MSI_ADDR_LO = 16'h0050;
  localparam [15:0] REG_MSI_ADDR_HI = 16'h0054;
  localparam [15:0] REG_CNT_FIRST = 16'h0080;
  localparam [15:0] REG_CNT_LAST = 16'h00a0;
  localparam [15:0] REG_ERR_INFO = 16'h00c0;
  localparam [15:0] REG_ERR_NODE = 16'h00c4;
  localparam [15:0] REG_ERR_ADDR_LO = 16'h00c8;
  localparam [15:0] REG_ERR_ADDR_HI = 16'h00cc;
  localparam [15:0] REG_CTX_BASE = 16'h4000;
  localparam [5:0] CTX_CTRL = 6'h00;
  localparam integer CTX_INDEX_LSB = 6;
  localparam integer CNT_INDEX_LSB = 2;
  localparam integer CNT_INDEX_W = 4;
  localparam integer CTRL_ENABLE_BIT = 0;
  localparam [31:0] ID_VALUE = 32'h4357_4d41;

  // Implemented bits of the stored registers
  localparam [31:0] CTRL_MASK = 32'h0000_0001;
  localparam [31:0] NODE_ID_MASK = 32'h0000_0fff;
  localparam [31:0] TIMEOUT_MASK = 32'h0000_ffff;
  localparam [31:0] TT_BASE_LO_MASK = 32'hffff_fff8;
  localparam [31:0] HI_MASK = 32'h0000_ffff;
  localparam [31:0] TT_SIZE_MASK = 32'hffff_ffff;
  localparam [31:0] MSI_ADDR_LO_MASK = 32'hffff_fffc;

  // Counter order, index is the word offset from CNT_DB_REJECT
  localparam integer COUNTERS = 9;
  localparam integer CNT_DB_REJECT = 0;
  localparam integer CNT_LOCAL_ERR = 1;
  localparam integer CNT_NACK_TX = 2;
  localparam integer CNT_NACK_RX = 3;
  localparam integer CNT_STALE_DROP = 4;
  localparam integer CNT_LATE_DROP = 5;
  localparam integer CNT_ABORT_RX = 6;
  localparam integer CNT_OVERFLOW = 7;
  localparam integer CNT_ACK_RX = 8;
  localparam integer COUNT_ADD_W = 2;

  // Register selects
  localparam [4:0] SEL_NONE = 5'd0;
  localparam [4:0] SEL_ID = 5'd1;
  localparam [4:0] SEL_CTRL = 5'd2;
  localparam [4:0] SEL_NODE_ID = 5'd3;
  localparam [4:0] SEL_STATUS = 5'd4;
  localparam [4:0] SEL_TIMEOUT = 5'd5;
  localparam [4:0] SEL_TT_BASE_LO = 5'd6;
  localparam [4:0] SEL_TT_BASE_HI = 5'd7;
  localparam [4:0] SEL_TT_SIZE = 5'd8;
  localparam [4:0] SEL_MSI_ADDR_LO = 5'd9;
  localparam [4:0] SEL_MSI_ADDR_HI = 5'd10;
  localparam [4:0] SEL_COUNTER = 5'd11;
  localparam [4:0] SEL_ERR_INFO = 5'd12;
  localparam [4:0] SEL_ERR_NODE = 5'd13;
  localparam [4:0] SEL_ERR_ADDR_LO = 5'd14;
  localparam [4:0] SEL_ERR_ADDR_HI = 5'd15;
  localparam [4:0] SEL_CTX_CTRL = 5'd16;

  // Register bus
  wire wr_valid;
  wire [15:0] wr_addr;
  wire [31:0] wr_data;
  wire [3:0] wr_strb;
  wire [15:0] rd_addr;
  reg [31:0] rd_data;
  wire [4:0] wr_sel = decode(wr_addr[15:2]);
  wire [4:0] rd_sel = decode(rd_addr[15:2]);
  wire wr_any = wr_valid && (wr_strb != 4'h0);

  // Stored global registers
  reg [31:0] ctrl_reg;
  reg [31:0] node_id_reg;
  reg [31:0] timeout_reg;
  reg [31:0] tt_base_lo_reg;
  reg [31:0] tt_base_hi_reg;
  reg [31:0] tt_size_reg;
  reg [31:0] msi_addr_lo_reg;
  reg [31:0] msi_addr_hi_reg;

  // Counters, first error and context table
  wire [COUNTERS*COUNT_ADD_W-1:0] count_add;
  reg [COUNTERS-1:0] count_clear;
  wire [COUNTERS*32-1:0] count_value;
  wire [CNT_INDEX_W-1:0] wr_count_index = wr_addr[CNT_INDEX_LSB+:CNT_INDEX_W];
  wire [CNT_INDEX_W-1:0] rd_count_index = rd_addr[CNT_INDEX_LSB+:CNT_INDEX_W];
  wire err_clear = wr_valid && (wr_sel == SEL_ERR_INFO) && wr_strb[3] && wr_data[31];
  wire [31:0] err_info;
  wire [31:0] err_node;
  wire [31:0] err_addr_lo;
  wire [31:0] err_addr_hi;
  wire [31:0] rd_ctx_ctrl;

  // Ignore the byte offset inside a word
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, wr_addr[1:0], rd_addr[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  assign node_id = node_id_reg[CW_NODE_W-1:0];
  assign global_enable = ctrl_reg[CTRL_ENABLE_BIT];
  assign timeout = timeout_reg[CW_TMO_W-1:0];
  assign ctx_teardown = {CW_NUM_CTX{1'b0}};

  // Decode a word address
  function [4:0] decode;
    input [13:0] index;
    reg [15:0] word;
    begin
      word   = {index, 2'b00};
      decode = SEL_NONE;
      if (word[15:14] == REG_CTX_BASE[15:14]) begin
        if (word[5:0] == CTX_CTRL) begin
          decode = SEL_CTX_CTRL;
        end
      end else if ((word >= REG_CNT_FIRST) && (word <= REG_CNT_LAST)) begin
        decode = SEL_COUNTER;
      end else begin
        case (word)
          REG_ID:          decode = SEL_ID;
          REG_CTRL:        decode = SEL_CTRL;
          REG_NODE_ID:     decode = SEL_NODE_ID;
          REG_STATUS:      decode = SEL_STATUS;
          REG_TIMEOUT:     decode = SEL_TIMEOUT;
          REG_TT_BASE_LO:  decode = SEL_TT_BASE_LO;
          REG_TT_BASE_HI:  decode = SEL_TT_BASE_HI;
          REG_TT_SIZE:     decode = SEL_TT_SIZE;
          REG_MSI_ADDR_LO: decode = SEL_MSI_ADDR_LO;
          REG_MSI_ADDR_HI: decode = SEL_MSI_ADDR_HI;
          REG_ERR_INFO:    decode = SEL_ERR_INFO;
          REG_ERR_NODE:    decode = SEL_ERR_NODE;
          REG_ERR_ADDR_LO: decode = SEL_ERR_ADDR_LO;
          REG_ERR_ADDR_HI: decode = SEL_ERR_ADDR_HI;
          default:         decode = SEL_NONE;
        endcase
      end
    end
  endfunction

  // Merge the written byte lanes into a register
  function [31:0] merge;
    input [31:0] old;
    input [31:0] data;
    input [3:0] strb;
    input [31:0] mask;
    reg [31:0] lanes;
    begin
      lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}} & mask;
      merge = (old & ~lanes) | (data & lanes);
    end
  endfunction

  // AXI4-Lite slave
  cw_reg_axil u_axil (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_reg_awaddr (s_reg_awaddr),
      .s_reg_awvalid(s_reg_awvalid),
      .s_reg_awready(s_reg_awready),
      .s_reg_wdata  (s_reg_wdata),
      .s_reg_wstrb  (s_reg_wstrb),
      .s_reg_wvalid (s_reg_wvalid),
      .s_reg_wready (s_reg_wready),
      .s_reg_bresp  (s_reg_bresp),
      .s_reg_bvalid (s_reg_bvalid),
      .s_reg_bready (s_reg_bready),
      .s_reg_araddr (s_reg_araddr),
      .s_reg_arvalid(s_reg_arvalid),
      .s_reg_arready(s_reg_arready),
      .s_reg_rdata  (s_reg_rdata),
      .s_reg_rresp  (s_reg_rresp),
      .s_reg_rvalid (s_reg_rvalid),
      .s_reg_rready (s_reg_rready),
      .wr_valid     (wr_valid),
      .wr_addr      (wr_addr),
      .wr_data      (wr_data),
      .wr_strb      (wr_strb),
      .wr_error     (wr_sel == SEL_NONE),
      .rd_addr      (rd_addr),
      .rd_data      (rd_data),
      .rd_error     (rd_sel == SEL_NONE)
  );

  // Write the global registers
  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg        <= 32'h0;
      node_id_reg     <= 32'h0;
      timeout_reg     <= 32'h0;
      tt_base_lo_reg  <= 32'h0;
      tt_base_hi_reg  <= 32'h0;
      tt_size_reg     <= 32'h0;
      msi_addr_lo_reg <= 32'h0;
      msi_addr_hi_reg <= 32'h0;
    end else if (wr_valid) begin
      case (wr_sel)
        SEL_CTRL: ctrl_reg <= merge(ctrl_reg, wr_data, wr_strb, CTRL_MASK);
        SEL_NODE_ID: node_id_reg <= merge(node_id_reg, wr_data, wr_strb, NODE_ID_MASK);
        SEL_TIMEOUT: timeout_reg <= merge(timeout_reg, wr_data, wr_strb, TIMEOUT_MASK);
        SEL_TT_BASE_LO: tt_base_lo_reg <= merge(tt_base_lo_reg, wr_data, wr_strb, TT_BASE_LO_MASK);
        SEL_TT_BASE_HI: tt_base_hi_reg <= merge(tt_base_hi_reg, wr_data, wr_strb, HI_MASK);
        SEL_TT_SIZE: tt_size_reg <= merge(tt_size_reg, wr_data, wr_strb, TT_SIZE_MASK);
        SEL_MSI_ADDR_LO:
        msi_addr_lo_reg <= merge(msi_addr_lo_reg, wr_data, wr_strb, MSI_ADDR_LO_MASK);
        SEL_MSI_ADDR_HI: msi_addr_hi_reg <= merge(msi_addr_hi_reg, wr_data, wr_strb, HI_MASK);
        default: ;
      endcase
    end
  end

  // Route events and clears to the counters, two sources may count at once
  assign count_add[CNT_DB_REJECT*COUNT_ADD_W+:COUNT_ADD_W] = {1'b0, db_reject};
  assign count_add[CNT_LOCAL_ERR*COUNT_ADD_W+:COUNT_ADD_W] =
      {1'b0, req_err_valid} + {1'b0, trk_err_valid};
  assign count_add[CNT_NACK_TX*COUNT_ADD_W+:COUNT_ADD_W] = {1'b0, nack_tx} + {1'b0, rsp_nack_tx};
  assign count_add[CNT_NACK_RX*COUNT_ADD_W+:COUNT_ADD_W] = {1'b0, nack_rx_valid};
  assign count_add[CNT_STALE_DROP*COUNT_ADD_W+:COUNT_ADD_W] = {1'b0, stale_drop};
  assign count_add[CNT_LATE_DROP*COUNT_ADD_W+:COUNT_ADD_W] = {1'b0, late_drop};
  assign count_add[CNT_ABORT_RX*COUNT_ADD_W+:COUNT_ADD_W] = {1'b0, abort_rx};
  assign count_add[CNT_OVERFLOW*COUNT_ADD_W+:COUNT_ADD_W] = 2'd0;
  assign count_add[CNT_ACK_RX*COUNT_ADD_W+:COUNT_ADD_W] = {1'b0, ack_rx};

  integer n;
  always @* begin
    for (n = 0; n < COUNTERS; n = n + 1) begin
      count_clear[n] = wr_any && (wr_sel == SEL_COUNTER) && (wr_count_index == n[CNT_INDEX_W-1:0]);
    end
  end

  cw_reg_err #(
      .COUNTERS   (COUNTERS),
      .COUNT_ADD_W(COUNT_ADD_W)
  ) u_err (
      .clk          (clk),
      .rst_n        (rst_n),
      .count_add    (count_add),
      .count_clear  (count_clear),
      .count_value  (count_value),
      .req_err_valid(req_err_valid),
      .req_err_code (req_err_code),
      .req_err_ctx  (req_err_ctx),
      .req_err_node (req_err_node),
      .req_err_cmd  (req_err_cmd),
      .req_err_addr (req_err_addr),
      .trk_err_valid(trk_err_valid),
      .trk_err_code (trk_err_code),
      .trk_err_ctx  (trk_err_ctx),
      .trk_err_node (trk_err_node),
      .trk_err_cmd  (trk_err_cmd),
      .trk_err_addr (trk_err_addr),
      .nack_rx_valid(nack_rx_valid),
      .nack_rx_code (nack_rx_code),
      .nack_rx_ctx  (nack_rx_ctx),
      .nack_rx_node (nack_rx_node),
      .nack_rx_cmd  (nack_rx_cmd),
      .nack_rx_addr (nack_rx_addr),
      .err_clear    (err_clear),
      .err_info     (err_info),
      .err_node     (err_node),
      .err_addr_lo  (err_addr_lo),
      .err_addr_hi  (err_addr_hi)
  );

  cw_reg_ctx u_ctx (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_en          (wr_valid && (wr_sel == SEL_CTX_CTRL)),
      .wr_ctx         (wr_addr[CTX_INDEX_LSB+:CW_CTX_W]),
      .wr_data        (wr_data),
      .wr_strb        (wr_strb[1:0]),
      .rd_ctx         (rd_addr[CTX_INDEX_LSB+:CW_CTX_W]),
      .rd_ctrl        (rd_ctx_ctrl),
      .ctx_enable     (ctx_enable),
      .ctx_priv       (ctx_priv),
      .ctx_incarnation(ctx_incarnation)
  );

  // Select the read data
  always @* begin
    case (rd_sel)
      SEL_ID:          rd_data = ID_VALUE;
      SEL_CTRL:        rd_data = ctrl_reg;
      SEL_NODE_ID:     rd_data = node_id_reg;
      SEL_TIMEOUT:     rd_data = timeout_reg;
      SEL_TT_BASE_LO:  rd_data = tt_base_lo_reg;
      SEL_TT_BASE_HI:  rd_data = tt_base_hi_reg;
      SEL_TT_SIZE:     rd_data = tt_size_reg;
      SEL_MSI_ADDR_LO: rd_data = msi_addr_lo_reg;
      SEL_MSI_ADDR_HI: rd_data = msi_addr_hi_reg;
      SEL_COUNTER:     rd_data = count_value[rd_count_index*32+:32];
      SEL_ERR_INFO:    rd_data = err_info;
      SEL_ERR_NODE:    rd_data = err_node;
      SEL_ERR_ADDR_LO: rd_data = err_addr_lo;
      SEL_ERR_ADDR_HI: rd_data = err_addr_hi;
      SEL_CTX_CTRL:    rd_data = rd_ctx_ctrl;
      default:         rd_data = 32'h0;
    endcase
  end

endmodule
