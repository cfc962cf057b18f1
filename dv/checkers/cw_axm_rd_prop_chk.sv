// AXI master read ID properties

module cw_axm_rd_prop_chk (
    clk,
    rst_n,
    m_axi_arid,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready
);

  `include "cw_rma_defs.vh"

  localparam integer IDS = 1 << CW_AXI_ID_W;

  input wire clk;
  input wire rst_n;
  input wire [CW_AXI_ID_W-1:0] m_axi_arid;
  input wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [CW_AXI_ID_W-1:0] m_axi_rid;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  input wire m_axi_rready;

  // Track the IDs with a read outstanding
  reg [IDS-1:0] outstanding_reg;

  wire ar_take = m_axi_arvalid && m_axi_arready;
  wire r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire ar_busy = outstanding_reg[m_axi_arid];

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {IDS{1'b0}};
    end else begin
      if (r_end) begin
        outstanding_reg[m_axi_rid] <= 1'b0;
      end
      if (ar_take) begin
        outstanding_reg[m_axi_arid] <= 1'b1;
      end
    end
  end

`ifdef FORMAL
  // Check that no outstanding ID is issued again
  axm_rd_id_unique :
  assert property (@(posedge clk) !rst_n || !ar_take || !ar_busy);
`else
  // Check that no outstanding ID is issued again
  axm_rd_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n) ar_take |-> !ar_busy);
`endif

endmodule

bind cw_axm_rd cw_axm_rd_prop_chk u_cw_axm_rd_prop_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_arid   (m_axi_arid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready)
);
