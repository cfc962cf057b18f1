// AXI master write path

module cw_axm_wr #(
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

  // AXI4 write channels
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

  localparam integer CLIENT_W = CW_AXI_ID_W - CW_WR_SUB_ID_W;
  localparam integer AW_W = CW_AXI_ID_W + CW_ADDR_W + CW_AXI_LEN_W;
  localparam integer W_W = 1 + CW_STRB_W + CW_BEAT_W;
  localparam integer ORDER_DEPTH = 4;

  integer                     aw_index;
  integer                     w_index;
  integer                     b_index;

  // AW arbitration
  wire    [WRITE_CLIENTS-1:0] aw_grant;
  wire                        aw_slot_ready;
  wire                        order_ready;
  wire                        aw_open = rst_n && aw_slot_ready && order_ready;
  wire                        aw_fire = aw_open && (aw_grant != {WRITE_CLIENTS{1'b0}});

  cw_rr_arb #(
      .N(WRITE_CLIENTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (s_wr_awvalid),
      .advance(aw_fire),
      .grant  (aw_grant)
  );

  assign s_wr_awready = aw_grant & {WRITE_CLIENTS{aw_open}};

  // Select the granted AW
  reg [      CLIENT_W-1:0] aw_client;
  reg [     CW_ADDR_W-1:0] aw_addr;
  reg [  CW_AXI_LEN_W-1:0] aw_len;
  reg [CW_WR_SUB_ID_W-1:0] aw_sub_id;

  always @* begin
    aw_client = {CLIENT_W{1'b0}};
    aw_addr   = {CW_ADDR_W{1'b0}};
    aw_len    = {CW_AXI_LEN_W{1'b0}};
    aw_sub_id = {CW_WR_SUB_ID_W{1'b0}};
    for (aw_index = 0; aw_index < WRITE_CLIENTS; aw_index = aw_index + 1) begin
      if (aw_grant[aw_index]) begin
        aw_client = aw_client | aw_index[CLIENT_W-1:0];
        aw_addr   = aw_addr | s_wr_awaddr[aw_index*CW_ADDR_W+:CW_ADDR_W];
        aw_len    = aw_len | s_wr_awlen[aw_index*CW_AXI_LEN_W+:CW_AXI_LEN_W];
        aw_sub_id = aw_sub_id | s_wr_awid[aw_index*CW_WR_SUB_ID_W+:CW_WR_SUB_ID_W];
      end
    end
  end

  // Register AW
  wire [AW_W-1:0] aw_out;
  wire            aw_out_valid;

  cw_skid #(
      .WIDTH(AW_W)
  ) u_aw_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_fire),
      .s_ready(aw_slot_ready),
      .s_data ({aw_client, aw_sub_id, aw_addr, aw_len}),
      .m_valid(aw_out_valid),
      .m_ready(m_axi_awready),
      .m_data (aw_out)
  );

  assign m_axi_awid    = aw_out[CW_ADDR_W+CW_AXI_LEN_W+:CW_AXI_ID_W];
  assign m_axi_awaddr  = aw_out[CW_AXI_LEN_W+:CW_ADDR_W];
  assign m_axi_awlen   = aw_out[0+:CW_AXI_LEN_W];
  assign m_axi_awsize  = CW_AXI_SIZE_32B;
  assign m_axi_awburst = CW_AXI_BURST_INCR;
  assign m_axi_awvalid = aw_out_valid && rst_n;

  // Pick the W owner
  // A burst granted in this cycle owns W at once when no older burst waits, so back-to-back
  // single-beat bursts leave no bubble.
  wire                order_valid;
  wire [CLIENT_W-1:0] order_client;
  wire [CLIENT_W-1:0] w_client = order_valid ? order_client : aw_client;
  wire                w_owned = order_valid || aw_fire;
  wire                w_slot_ready;
  wire                w_open = rst_n && w_owned && w_slot_ready;

  assign s_wr_wready = ({{(WRITE_CLIENTS - 1) {1'b0}}, 1'b1} << w_client) & {WRITE_CLIENTS{w_open}};

  // Select the owner's W beat
  reg           w_valid;
  reg [W_W-1:0] w_beat;

  always @* begin
    w_valid = 1'b0;
    w_beat  = {W_W{1'b0}};
    for (w_index = 0; w_index < WRITE_CLIENTS; w_index = w_index + 1) begin
      if (w_client == w_index[CLIENT_W-1:0]) begin
        w_valid = s_wr_wvalid[w_index];
        w_beat = {
          s_wr_wlast[w_index],
          s_wr_wstrb[w_index*CW_STRB_W+:CW_STRB_W],
          s_wr_wdata[w_index*CW_BEAT_W+:CW_BEAT_W]
        };
      end
    end
  end

  wire w_fire = w_open && w_valid;
  wire w_burst_done = w_fire && w_beat[W_W-1];

  // Track bursts waiting for W
  wire order_push = aw_fire && (order_valid || !w_burst_done);
  wire order_pop = order_valid && w_burst_done;

  // The occupancy output is left open because s_ready already limits pushes.
  /* verilator lint_off PINCONNECTEMPTY */
  cw_fifo #(
      .WIDTH(CLIENT_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(order_push),
      .s_ready(order_ready),
      .s_data (aw_client),
      .m_valid(order_valid),
      .m_ready(order_pop),
      .m_data (order_client),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Register W
  wire [W_W-1:0] w_out;
  wire           w_out_valid;

  cw_skid #(
      .WIDTH(W_W)
  ) u_w_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(w_fire),
      .s_ready(w_slot_ready),
      .s_data (w_beat),
      .m_valid(w_out_valid),
      .m_ready(m_axi_wready),
      .m_data (w_out)
  );

  assign m_axi_wdata  = w_out[0+:CW_BEAT_W];
  assign m_axi_wstrb  = w_out[CW_BEAT_W+:CW_STRB_W];
  assign m_axi_wlast  = w_out[W_W-1] && w_out_valid;
  assign m_axi_wvalid = w_out_valid && rst_n;

  // Steer B by client
  wire [     CLIENT_W-1:0] b_client = m_axi_bid[CW_AXI_ID_W-1:CW_WR_SUB_ID_W];
  reg  [WRITE_CLIENTS-1:0] b_onehot;

  always @* begin
    b_onehot = {WRITE_CLIENTS{1'b0}};
    for (b_index = 0; b_index < WRITE_CLIENTS; b_index = b_index + 1) begin
      if (b_client == b_index[CLIENT_W-1:0]) begin
        b_onehot[b_index] = m_axi_bvalid;
      end
    end
  end

  reg [ WRITE_CLIENTS-1:0] b_valid_reg;
  reg [CW_WR_SUB_ID_W-1:0] b_id_reg;
  reg [ CW_AXI_RESP_W-1:0] b_resp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= {WRITE_CLIENTS{1'b0}};
      b_id_reg    <= {CW_WR_SUB_ID_W{1'b0}};
      b_resp_reg  <= CW_AXI_RESP_OKAY;
    end else begin
      b_valid_reg <= b_onehot;
      if (m_axi_bvalid) begin
        b_id_reg   <= m_axi_bid[CW_WR_SUB_ID_W-1:0];
        b_resp_reg <= m_axi_bresp;
      end
    end
  end

  assign m_axi_bready = rst_n;
  assign m_wr_bvalid  = b_valid_reg & {WRITE_CLIENTS{rst_n}};
  assign m_wr_bid     = b_id_reg;
  assign m_wr_bresp   = b_resp_reg;

endmodule
