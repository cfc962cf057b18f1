// Register AXI4-Lite slave

module cw_reg_axil (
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

    // Register bus, one write and one read access at a time
    output wire        wr_valid,
    output wire [15:0] wr_addr,
    output wire [31:0] wr_data,
    output wire [ 3:0] wr_strb,
    input  wire        wr_error,
    output wire [15:0] rd_addr,
    input  wire [31:0] rd_data,
    input  wire        rd_error
);

  `include "cw_rma_defs.vh"

  // Write address and data holding registers
  reg         aw_full_reg;
  reg         aw_full_next;
  reg  [15:0] aw_addr_reg;
  reg         w_full_reg;
  reg         w_full_next;
  reg  [31:0] w_data_reg;
  reg  [ 3:0] w_strb_reg;
  reg         aw_ready_reg;
  reg         w_ready_reg;
  reg         b_valid_reg;
  reg         b_valid_next;
  reg  [ 1:0] b_resp_reg;

  // Read address and data registers
  reg         ar_full_reg;
  reg         ar_full_next;
  reg  [15:0] ar_addr_reg;
  reg         ar_ready_reg;
  reg         r_valid_reg;
  reg         r_valid_next;
  reg  [31:0] r_data_reg;
  reg  [ 1:0] r_resp_reg;

  wire        aw_hs = s_reg_awvalid && aw_ready_reg;
  wire        w_hs = s_reg_wvalid && w_ready_reg;
  wire        b_hs = b_valid_reg && s_reg_bready;
  wire        do_write = aw_full_reg && w_full_reg && !b_valid_reg;

  wire        ar_hs = s_reg_arvalid && ar_ready_reg;
  wire        r_hs = r_valid_reg && s_reg_rready;
  wire        do_read = ar_full_reg && !r_valid_reg;

  assign s_reg_awready = aw_ready_reg;
  assign s_reg_wready  = w_ready_reg;
  assign s_reg_bvalid  = b_valid_reg;
  assign s_reg_bresp   = b_resp_reg;
  assign s_reg_arready = ar_ready_reg;
  assign s_reg_rvalid  = r_valid_reg;
  assign s_reg_rdata   = r_data_reg;
  assign s_reg_rresp   = r_resp_reg;

  assign wr_valid      = do_write;
  assign wr_addr       = aw_addr_reg;
  assign wr_data       = w_data_reg;
  assign wr_strb       = w_strb_reg;
  assign rd_addr       = ar_addr_reg;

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
    if (do_write) begin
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
    if (do_read) begin
      ar_full_next = 1'b0;
      r_valid_next = 1'b1;
    end else if (r_hs) begin
      r_valid_next = 1'b0;
    end
  end

  // Handshake state, READY lowered while a transfer is held or answered
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_full_reg  <= 1'b0;
      w_full_reg   <= 1'b0;
      b_valid_reg  <= 1'b0;
      aw_ready_reg <= 1'b0;
      w_ready_reg  <= 1'b0;
      ar_full_reg  <= 1'b0;
      r_valid_reg  <= 1'b0;
      ar_ready_reg <= 1'b0;
    end else begin
      aw_full_reg  <= aw_full_next;
      w_full_reg   <= w_full_next;
      b_valid_reg  <= b_valid_next;
      aw_ready_reg <= !aw_full_next && !b_valid_next;
      w_ready_reg  <= !w_full_next && !b_valid_next;
      ar_full_reg  <= ar_full_next;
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
    if (do_write) begin
      b_resp_reg <= wr_error ? CW_AXI_RESP_SLVERR : CW_AXI_RESP_OKAY;
    end
    if (do_read) begin
      r_data_reg <= rd_error ? 32'h0 : rd_data;
      r_resp_reg <= rd_error ? CW_AXI_RESP_SLVERR : CW_AXI_RESP_OKAY;
    end
  end

endmodule
