// AXI master read proof harness

module cw_axm_rd_fv (
    clk,
    rst_n,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    s_rd_valid,
    s_rd_addr,
    s_rd_len,
    s_rd_tag
);

  `include "cw_rma_defs.vh"

  localparam integer READ_CLIENTS = CW_RD_CLIENTS;
  localparam integer IDS = 1 << CW_AXI_ID_W;

  input wire clk;
  input wire rst_n;
  input wire m_axi_arready;
  input wire [CW_AXI_ID_W-1:0] m_axi_rid;
  input wire [CW_BEAT_W-1:0] m_axi_rdata;
  input wire [CW_AXI_RESP_W-1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  input wire [READ_CLIENTS-1:0] s_rd_valid;
  input wire [READ_CLIENTS*CW_ADDR_W-1:0] s_rd_addr;
  input wire [READ_CLIENTS*CW_AXI_LEN_W-1:0] s_rd_len;
  input wire [READ_CLIENTS*CW_RD_TAG_W-1:0] s_rd_tag;

  wire [CW_AXI_ID_W-1:0] m_axi_arid;
  wire [CW_ADDR_W-1:0] m_axi_araddr;
  wire [CW_AXI_LEN_W-1:0] m_axi_arlen;
  wire [CW_AXI_SIZE_W-1:0] m_axi_arsize;
  wire [CW_AXI_BURST_W-1:0] m_axi_arburst;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire [READ_CLIENTS-1:0] s_rd_ready;
  wire [READ_CLIENTS-1:0] m_rd_valid;
  wire [CW_BEAT_W-1:0] m_rd_data;
  wire [CW_AXI_RESP_W-1:0] m_rd_resp;
  wire m_rd_last;
  wire [CW_RD_TAG_W-1:0] m_rd_tag;

  cw_axm_rd #(
      .READ_CLIENTS(READ_CLIENTS)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .s_rd_valid   (s_rd_valid),
      .s_rd_ready   (s_rd_ready),
      .s_rd_addr    (s_rd_addr),
      .s_rd_len     (s_rd_len),
      .s_rd_tag     (s_rd_tag),
      .m_rd_valid   (m_rd_valid),
      .m_rd_data    (m_rd_data),
      .m_rd_resp    (m_rd_resp),
      .m_rd_last    (m_rd_last),
      .m_rd_tag     (m_rd_tag)
  );

  // Start in reset
  reg start_reg = 1'b1;

  always @(posedge clk) begin
    start_reg <= 1'b0;
  end

  always @* begin
    if (start_reg) begin
      assume (!rst_n);
    end
  end

  // Answer only reads that were issued
  reg [IDS-1:0] issued_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      issued_reg <= {IDS{1'b0}};
    end else begin
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) begin
        issued_reg[m_axi_rid] <= 1'b0;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        issued_reg[m_axi_arid] <= 1'b1;
      end
    end
  end

  always @* begin
    assume (!m_axi_rvalid || issued_reg[m_axi_rid]);
  end

endmodule
