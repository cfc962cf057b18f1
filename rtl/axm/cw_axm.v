// Host AXI4 master

module cw_axm #(
    parameter integer READ_CLIENTS  = 3,
    parameter integer WRITE_CLIENTS = 4
) (
    clk,
    rst_n,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    s_rd_valid,
    s_rd_ready,
    s_rd_addr,
    s_rd_len,
    s_rd_tag,
    m_rd_valid,
    m_rd_data,
    m_rd_resp,
    m_rd_last,
    m_rd_tag,
    s_wr_awvalid,
    s_wr_awready,
    s_wr_awaddr,
    s_wr_awlen,
    s_wr_awid,
    s_wr_wvalid,
    s_wr_wready,
    s_wr_wdata,
    s_wr_wstrb,
    s_wr_wlast,
    m_wr_bvalid,
    m_wr_bid,
    m_wr_bresp
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  // AXI4 master
  output wire [CW_AXI_ID_W-1:0] m_axi_awid;
  output wire [CW_ADDR_W-1:0] m_axi_awaddr;
  output wire [CW_AXI_LEN_W-1:0] m_axi_awlen;
  output wire [CW_AXI_SIZE_W-1:0] m_axi_awsize;
  output wire [CW_AXI_BURST_W-1:0] m_axi_awburst;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [CW_BEAT_W-1:0] m_axi_wdata;
  output wire [CW_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [CW_AXI_ID_W-1:0] m_axi_bid;
  input wire [CW_AXI_RESP_W-1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire [CW_AXI_ID_W-1:0] m_axi_arid;
  output wire [CW_ADDR_W-1:0] m_axi_araddr;
  output wire [CW_AXI_LEN_W-1:0] m_axi_arlen;
  output wire [CW_AXI_SIZE_W-1:0] m_axi_arsize;
  output wire [CW_AXI_BURST_W-1:0] m_axi_arburst;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [CW_AXI_ID_W-1:0] m_axi_rid;
  input wire [CW_BEAT_W-1:0] m_axi_rdata;
  input wire [CW_AXI_RESP_W-1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // Read clients
  input wire [READ_CLIENTS-1:0] s_rd_valid;
  output wire [READ_CLIENTS-1:0] s_rd_ready;
  input wire [READ_CLIENTS*CW_ADDR_W-1:0] s_rd_addr;
  input wire [READ_CLIENTS*CW_AXI_LEN_W-1:0] s_rd_len;
  input wire [READ_CLIENTS*CW_RD_TAG_W-1:0] s_rd_tag;
  output wire [READ_CLIENTS-1:0] m_rd_valid;
  output wire [CW_BEAT_W-1:0] m_rd_data;
  output wire [CW_AXI_RESP_W-1:0] m_rd_resp;
  output wire m_rd_last;
  output wire [CW_RD_TAG_W-1:0] m_rd_tag;

  // Write clients
  input wire [WRITE_CLIENTS-1:0] s_wr_awvalid;
  output wire [WRITE_CLIENTS-1:0] s_wr_awready;
  input wire [WRITE_CLIENTS*CW_ADDR_W-1:0] s_wr_awaddr;
  input wire [WRITE_CLIENTS*CW_AXI_LEN_W-1:0] s_wr_awlen;
  input wire [WRITE_CLIENTS*CW_WR_SUB_ID_W-1:0] s_wr_awid;
  input wire [WRITE_CLIENTS-1:0] s_wr_wvalid;
  output wire [WRITE_CLIENTS-1:0] s_wr_wready;
  input wire [WRITE_CLIENTS*CW_BEAT_W-1:0] s_wr_wdata;
  input wire [WRITE_CLIENTS*CW_STRB_W-1:0] s_wr_wstrb;
  input wire [WRITE_CLIENTS-1:0] s_wr_wlast;
  output wire [WRITE_CLIENTS-1:0] m_wr_bvalid;
  output wire [CW_WR_SUB_ID_W-1:0] m_wr_bid;
  output wire [CW_AXI_RESP_W-1:0] m_wr_bresp;

  // Read path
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

  // Write path
  cw_axm_wr #(
      .WRITE_CLIENTS(WRITE_CLIENTS)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .s_wr_awvalid (s_wr_awvalid),
      .s_wr_awready (s_wr_awready),
      .s_wr_awaddr  (s_wr_awaddr),
      .s_wr_awlen   (s_wr_awlen),
      .s_wr_awid    (s_wr_awid),
      .s_wr_wvalid  (s_wr_wvalid),
      .s_wr_wready  (s_wr_wready),
      .s_wr_wdata   (s_wr_wdata),
      .s_wr_wstrb   (s_wr_wstrb),
      .s_wr_wlast   (s_wr_wlast),
      .m_wr_bvalid  (m_wr_bvalid),
      .m_wr_bid     (m_wr_bid),
      .m_wr_bresp   (m_wr_bresp)
  );

endmodule
