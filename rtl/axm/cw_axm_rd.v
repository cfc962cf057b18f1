// AXI master read path

module cw_axm_rd #(
    parameter integer READ_CLIENTS = 3
) (
    clk,
    rst_n,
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
    m_rd_tag
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  // AXI4 read channels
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

  localparam integer CLIENT_W = (READ_CLIENTS > 1) ? $clog2(READ_CLIENTS) : 1;
  localparam integer AR_W = CW_RD_ID_W + CW_ADDR_W + CW_AXI_LEN_W;
  localparam integer UPPER_ID_W = CW_AXI_ID_W - CW_RD_ID_W;

  // Read ID pool
  reg     [  CW_RD_IDS-1:0] free_reg;
  reg     [  CW_RD_IDS-1:0] free_next;
  reg     [   CLIENT_W-1:0] owner_reg                [0:CW_RD_IDS-1];
  reg     [CW_RD_TAG_W-1:0] tag_reg                  [0:CW_RD_IDS-1];

  // Lowest free ID
  reg     [ CW_RD_ID_W-1:0] alloc_id;
  wire                      id_available = |free_reg;
  integer                   id;
  integer                   client;

  always @* begin
    alloc_id = {CW_RD_ID_W{1'b0}};
    for (id = CW_RD_IDS - 1; id >= 0; id = id - 1) begin
      if (free_reg[id]) begin
        alloc_id = id[CW_RD_ID_W-1:0];
      end
    end
  end

  // Client arbitration
  wire                    tlb_request = s_rd_valid[CW_RD_CLIENT_TLB];
  wire [READ_CLIENTS-1:0] shared_request = tlb_request ? {READ_CLIENTS{1'b0}} : s_rd_valid;
  wire [READ_CLIENTS-1:0] shared_grant;
  wire [READ_CLIENTS-1:0] tlb_grant = {{(READ_CLIENTS - 1) {1'b0}}, 1'b1} << CW_RD_CLIENT_TLB;
  wire [READ_CLIENTS-1:0] grant = tlb_request ? tlb_grant : shared_grant;
  wire                    ar_slot_ready;
  wire                    ar_open = rst_n && id_available && ar_slot_ready;
  wire                    ar_fire = ar_open && (grant != {READ_CLIENTS{1'b0}});

  cw_rr_arb #(
      .N(READ_CLIENTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (shared_request),
      .advance(ar_fire && !tlb_request),
      .grant  (shared_grant)
  );

  assign s_rd_ready = grant & {READ_CLIENTS{ar_open}};

  // Select the granted request
  reg [    CLIENT_W-1:0] grant_client;
  reg [   CW_ADDR_W-1:0] grant_addr;
  reg [CW_AXI_LEN_W-1:0] grant_len;
  reg [ CW_RD_TAG_W-1:0] grant_tag;

  always @* begin
    grant_client = {CLIENT_W{1'b0}};
    grant_addr   = {CW_ADDR_W{1'b0}};
    grant_len    = {CW_AXI_LEN_W{1'b0}};
    grant_tag    = {CW_RD_TAG_W{1'b0}};
    for (client = 0; client < READ_CLIENTS; client = client + 1) begin
      if (grant[client]) begin
        grant_client = grant_client | client[CLIENT_W-1:0];
        grant_addr   = grant_addr | s_rd_addr[client*CW_ADDR_W+:CW_ADDR_W];
        grant_len    = grant_len | s_rd_len[client*CW_AXI_LEN_W+:CW_AXI_LEN_W];
        grant_tag    = grant_tag | s_rd_tag[client*CW_RD_TAG_W+:CW_RD_TAG_W];
      end
    end
  end

  // Record owner and tag per ID
  always @(posedge clk) begin
    if (ar_fire) begin
      owner_reg[alloc_id] <= grant_client;
      tag_reg[alloc_id]   <= grant_tag;
    end
  end

  // Register AR
  wire [AR_W-1:0] ar_out;
  wire            ar_out_valid;

  cw_skid #(
      .WIDTH(AR_W)
  ) u_ar_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ar_fire),
      .s_ready(ar_slot_ready),
      .s_data ({alloc_id, grant_addr, grant_len}),
      .m_valid(ar_out_valid),
      .m_ready(m_axi_arready),
      .m_data (ar_out)
  );

  assign m_axi_arid    = {{UPPER_ID_W{1'b0}}, ar_out[CW_ADDR_W+CW_AXI_LEN_W+:CW_RD_ID_W]};
  assign m_axi_araddr  = ar_out[CW_AXI_LEN_W+:CW_ADDR_W];
  assign m_axi_arlen   = ar_out[0+:CW_AXI_LEN_W];
  assign m_axi_arsize  = CW_AXI_SIZE_32B;
  assign m_axi_arburst = CW_AXI_BURST_INCR;
  assign m_axi_arvalid = ar_out_valid && rst_n;

  // Accept R beats of IDs in use
  wire [CW_RD_ID_W-1:0] r_id = m_axi_rid[CW_RD_ID_W-1:0];
  wire r_known = (m_axi_rid[CW_AXI_ID_W-1:CW_RD_ID_W] == {UPPER_ID_W{1'b0}}) && !free_reg[r_id];
  wire r_fire = m_axi_rvalid && rst_n && r_known;
  wire r_done = r_fire && m_axi_rlast;

  assign m_axi_rready = rst_n;

  // Update the free pool
  always @* begin
    free_next = free_reg;
    if (ar_fire) begin
      free_next[alloc_id] = 1'b0;
    end
    if (r_done) begin
      free_next[r_id] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg <= {CW_RD_IDS{1'b1}};
    end else begin
      free_reg <= free_next;
    end
  end

  // Steer R to the owner
  reg [READ_CLIENTS-1:0] rd_valid_reg;
  reg [CW_BEAT_W-1:0] rd_data_reg;
  reg [CW_AXI_RESP_W-1:0] rd_resp_reg;
  reg rd_last_reg;
  reg [CW_RD_TAG_W-1:0] rd_tag_reg;
  wire [READ_CLIENTS-1:0] r_owner_onehot = {{(READ_CLIENTS - 1) {1'b0}}, 1'b1} << owner_reg[r_id];

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= {READ_CLIENTS{1'b0}};
      rd_resp_reg  <= CW_AXI_RESP_OKAY;
      rd_last_reg  <= 1'b0;
      rd_tag_reg   <= {CW_RD_TAG_W{1'b0}};
    end else begin
      rd_valid_reg <= r_fire ? r_owner_onehot : {READ_CLIENTS{1'b0}};
      if (r_fire) begin
        rd_resp_reg <= m_axi_rresp;
        rd_last_reg <= m_axi_rlast;
        rd_tag_reg  <= tag_reg[r_id];
      end
    end
  end

  always @(posedge clk) begin
    if (r_fire) begin
      rd_data_reg <= m_axi_rdata;
    end
  end

  assign m_rd_valid = rd_valid_reg & {READ_CLIENTS{rst_n}};
  assign m_rd_data  = rd_data_reg;
  assign m_rd_resp  = rd_resp_reg;
  assign m_rd_last  = rd_last_reg;
  assign m_rd_tag   = rd_tag_reg;

endmodule
