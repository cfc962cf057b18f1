// Register AXI4-Lite slave

module cw_reg_axil (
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
    wr_req,
    wr_addr,
    wr_data,
    wr_strb,
    wr_issue,
    wr_answer,
    wr_error,
    rd_req,
    rd_addr,
    rd_issue,
    rd_answer,
    rd_data,
    rd_error
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  // AXI4-Lite slave
  input wire [CW_REG_ADDR_W-1:0] s_reg_awaddr;
  input wire s_reg_awvalid;
  output wire s_reg_awready;
  input wire [CW_REG_DATA_W-1:0] s_reg_wdata;
  input wire [CW_REG_STRB_W-1:0] s_reg_wstrb;
  input wire s_reg_wvalid;
  output wire s_reg_wready;
  output wire [CW_AXI_RESP_W-1:0] s_reg_bresp;
  output wire s_reg_bvalid;
  input wire s_reg_bready;
  input wire [CW_REG_ADDR_W-1:0] s_reg_araddr;
  input wire s_reg_arvalid;
  output wire s_reg_arready;
  output wire [CW_REG_DATA_W-1:0] s_reg_rdata;
  output wire [CW_AXI_RESP_W-1:0] s_reg_rresp;
  output wire s_reg_rvalid;
  input wire s_reg_rready;

  // Write access
  output wire wr_req;
  output wire [CW_REG_ADDR_W-1:0] wr_addr;
  output wire [CW_REG_DATA_W-1:0] wr_data;
  output wire [CW_REG_STRB_W-1:0] wr_strb;
  input wire wr_issue;
  input wire wr_answer;
  input wire wr_error;

  // Read access
  output wire rd_req;
  output wire [CW_REG_ADDR_W-1:0] rd_addr;
  input wire rd_issue;
  input wire rd_answer;
  input wire [CW_REG_DATA_W-1:0] rd_data;
  input wire rd_error;

  // Write holding registers
  reg                      aw_full_reg;
  reg                      aw_full_next;
  reg  [CW_REG_ADDR_W-1:0] aw_addr_reg;
  reg                      w_full_reg;
  reg                      w_full_next;
  reg  [CW_REG_DATA_W-1:0] w_data_reg;
  reg  [CW_REG_STRB_W-1:0] w_strb_reg;
  reg                      wr_wait_reg;
  reg                      aw_ready_reg;
  reg                      w_ready_reg;
  reg                      b_valid_reg;
  reg                      b_valid_next;
  reg  [CW_AXI_RESP_W-1:0] b_resp_reg;

  // Read address and data registers
  reg                      ar_full_reg;
  reg                      ar_full_next;
  reg  [CW_REG_ADDR_W-1:0] ar_addr_reg;
  reg                      rd_wait_reg;
  reg                      ar_ready_reg;
  reg                      r_valid_reg;
  reg                      r_valid_next;
  reg  [CW_REG_DATA_W-1:0] r_data_reg;
  reg  [CW_AXI_RESP_W-1:0] r_resp_reg;

  wire                     aw_hs = s_reg_awvalid && aw_ready_reg;
  wire                     w_hs = s_reg_wvalid && w_ready_reg;
  wire                     b_hs = b_valid_reg && s_reg_bready;
  wire                     ar_hs = s_reg_arvalid && ar_ready_reg;
  wire                     r_hs = r_valid_reg && s_reg_rready;

  assign s_reg_awready = aw_ready_reg;
  assign s_reg_wready = w_ready_reg;
  assign s_reg_bvalid = b_valid_reg;
  assign s_reg_bresp = b_resp_reg;
  assign s_reg_arready = ar_ready_reg;
  assign s_reg_rvalid = r_valid_reg;
  assign s_reg_rdata = r_data_reg;
  assign s_reg_rresp = r_resp_reg;

  // Hold accesses until answered
  // One of each kind is open at a time.
  assign wr_req = aw_full_reg && w_full_reg && !b_valid_reg && !wr_wait_reg;
  assign wr_addr = aw_addr_reg;
  assign wr_data = w_data_reg;
  assign wr_strb = w_strb_reg;
  assign rd_req = ar_full_reg && !r_valid_reg && !rd_wait_reg;
  assign rd_addr = ar_addr_reg;

  // Next write state
  always @* begin
    aw_full_next = aw_full_reg;
    w_full_next  = w_full_reg;
    b_valid_next = b_valid_reg;
    if (aw_hs) begin
      aw_full_next = 1'b1;
    end
    if (w_hs) begin
      w_full_next = 1'b1;
    end
    if (wr_answer) begin
      aw_full_next = 1'b0;
      w_full_next  = 1'b0;
      b_valid_next = 1'b1;
    end else if (b_hs) begin
      b_valid_next = 1'b0;
    end
  end

  // Next read state
  always @* begin
    ar_full_next = ar_full_reg;
    r_valid_next = r_valid_reg;
    if (ar_hs) begin
      ar_full_next = 1'b1;
    end
    if (rd_answer) begin
      ar_full_next = 1'b0;
      r_valid_next = 1'b1;
    end else if (r_hs) begin
      r_valid_next = 1'b0;
    end
  end

  // Handshake state
  // READY is held low while a transfer is held or answered.
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_full_reg  <= 1'b0;
      w_full_reg   <= 1'b0;
      wr_wait_reg  <= 1'b0;
      b_valid_reg  <= 1'b0;
      aw_ready_reg <= 1'b0;
      w_ready_reg  <= 1'b0;
      ar_full_reg  <= 1'b0;
      rd_wait_reg  <= 1'b0;
      r_valid_reg  <= 1'b0;
      ar_ready_reg <= 1'b0;
    end else begin
      aw_full_reg  <= aw_full_next;
      w_full_reg   <= w_full_next;
      wr_wait_reg  <= (wr_wait_reg || wr_issue) && !wr_answer;
      b_valid_reg  <= b_valid_next;
      aw_ready_reg <= !aw_full_next && !b_valid_next;
      w_ready_reg  <= !w_full_next && !b_valid_next;
      ar_full_reg  <= ar_full_next;
      rd_wait_reg  <= (rd_wait_reg || rd_issue) && !rd_answer;
      r_valid_reg  <= r_valid_next;
      ar_ready_reg <= !ar_full_next && !r_valid_next;
    end
  end

  // Capture address and data
  always @(posedge clk) begin
    if (aw_hs) begin
      aw_addr_reg <= s_reg_awaddr;
    end
    if (w_hs) begin
      w_data_reg <= s_reg_wdata;
      w_strb_reg <= s_reg_wstrb;
    end
    if (ar_hs) begin
      ar_addr_reg <= s_reg_araddr;
    end
  end

  // Register the responses
  always @(posedge clk) begin
    if (wr_answer) begin
      b_resp_reg <= wr_error ? CW_AXI_RESP_SLVERR : CW_AXI_RESP_OKAY;
    end
    if (rd_answer) begin
      r_data_reg <= rd_error ? {CW_REG_DATA_W{1'b0}} : rd_data;
      r_resp_reg <= rd_error ? CW_AXI_RESP_SLVERR : CW_AXI_RESP_OKAY;
    end
  end

endmodule
