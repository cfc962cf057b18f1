// AXI master checker

module cw_axm_chk #(
    parameter int READ_CLIENTS = 3,
    parameter int WRITE_CLIENTS = 4,
    parameter int ReadIds = 32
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
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    s_rd_valid,
    s_rd_ready,
    s_rd_addr,
    s_rd_len,
    s_rd_tag,
    id_free,
    ar_room,
    m_rd_valid,
    s_wr_awready,
    s_wr_wready,
    m_wr_bvalid
);

  `include "cw_rma_defs.vh"

  input logic clk;
  input logic rst_n;

  input logic [CW_AXI_ID_W-1:0] m_axi_awid;
  input logic [CW_ADDR_W-1:0] m_axi_awaddr;
  input logic [CW_AXI_LEN_W-1:0] m_axi_awlen;
  input logic [CW_AXI_SIZE_W-1:0] m_axi_awsize;
  input logic [CW_AXI_BURST_W-1:0] m_axi_awburst;
  input logic m_axi_awvalid;
  input logic m_axi_awready;
  input logic m_axi_wlast;
  input logic m_axi_wvalid;
  input logic m_axi_wready;
  input logic [CW_AXI_ID_W-1:0] m_axi_bid;
  input logic [CW_AXI_RESP_W-1:0] m_axi_bresp;
  input logic m_axi_bvalid;
  input logic m_axi_bready;
  input logic [CW_AXI_ID_W-1:0] m_axi_arid;
  input logic [CW_ADDR_W-1:0] m_axi_araddr;
  input logic [CW_AXI_LEN_W-1:0] m_axi_arlen;
  input logic [CW_AXI_SIZE_W-1:0] m_axi_arsize;
  input logic [CW_AXI_BURST_W-1:0] m_axi_arburst;
  input logic m_axi_arvalid;
  input logic m_axi_arready;
  input logic [CW_AXI_ID_W-1:0] m_axi_rid;
  input logic [CW_AXI_RESP_W-1:0] m_axi_rresp;
  input logic m_axi_rlast;
  input logic m_axi_rvalid;
  input logic m_axi_rready;

  input logic [READ_CLIENTS-1:0] s_rd_valid;
  input logic [READ_CLIENTS-1:0] s_rd_ready;
  input logic [READ_CLIENTS*CW_ADDR_W-1:0] s_rd_addr;
  input logic [READ_CLIENTS*CW_AXI_LEN_W-1:0] s_rd_len;
  input logic [READ_CLIENTS*CW_RD_TAG_W-1:0] s_rd_tag;
  input logic [CW_RD_IDS-1:0] id_free;
  input logic ar_room;
  input logic [READ_CLIENTS-1:0] m_rd_valid;
  input logic [WRITE_CLIENTS-1:0] s_wr_awready;
  input logic [WRITE_CLIENTS-1:0] s_wr_wready;
  input logic [WRITE_CLIENTS-1:0] m_wr_bvalid;

  localparam int WalkClient = CW_RD_CLIENT_TLB;
  localparam logic [READ_CLIENTS-1:0] WalkMask = READ_CLIENTS'(1) << WalkClient;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Hold valid and payload until ready
  aw_stable :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));

  w_stable :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wlast));

  ar_stable :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));

  r_stable :
  assert property (m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(
      {m_axi_rid, m_axi_rresp, m_axi_rlast}
  ));

  b_stable :
  assert property (m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  ));

  // Check fixed burst attributes
  aw_attributes :
  assert property (m_axi_awvalid |-> m_axi_awsize == CW_AXI_SIZE_32B &&
                   m_axi_awburst == CW_AXI_BURST_INCR);

  ar_attributes :
  assert property (m_axi_arvalid |-> m_axi_arsize == CW_AXI_SIZE_32B &&
                   m_axi_arburst == CW_AXI_BURST_INCR);

  // Keep R and B ready out of reset
  r_always_ready :
  assert property (m_axi_rready);

  b_always_ready :
  assert property (m_axi_bready);

  // Steer each beat to at most one client
  rd_steer_onehot :
  assert property ($onehot0(m_rd_valid));

  b_steer_onehot :
  assert property ($onehot0(m_wr_bvalid));

  // Accept nothing in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      no_ready_in_reset :
      assert (s_rd_ready == '0 && s_wr_awready == '0 && s_wr_wready == '0
              && !m_axi_rready && !m_axi_bready);
      no_valid_in_reset :
      assert (!m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid
              && m_rd_valid == '0 && m_wr_bvalid == '0);
    end
  end

  // Track read IDs in flight
  logic [ReadIds-1:0] id_busy;
  int unsigned reads_in_flight;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;

  always @(posedge clk) begin
    if (!rst_n) begin
      id_busy <= '0;
      reads_in_flight <= 0;
    end else begin
      if (r_fire) begin
        r_id_in_flight :
        assert (m_axi_rid[CW_AXI_ID_W-1:CW_RD_ID_W] == '0 && id_busy[m_axi_rid[CW_RD_ID_W-1:0]]);
      end
      if (ar_fire) begin
        ar_id_in_pool : assert (m_axi_arid[CW_AXI_ID_W-1:CW_RD_ID_W] == '0);
        ar_id_not_reused :
        assert (!id_busy[m_axi_arid[CW_RD_ID_W-1:0]] ||
                (r_fire && m_axi_rlast && m_axi_rid == m_axi_arid));
      end
      reads_in_flight <= reads_in_flight + (ar_fire ? 1 : 0) - ((r_fire && m_axi_rlast) ? 1 : 0);
      for (int id = 0; id < ReadIds; id++) begin
        if (r_fire && m_axi_rlast && m_axi_rid[CW_RD_ID_W-1:0] == id[CW_RD_ID_W-1:0]) begin
          id_busy[id] <= 1'b0;
        end
        if (ar_fire && m_axi_arid[CW_RD_ID_W-1:0] == id[CW_RD_ID_W-1:0]) begin
          id_busy[id] <= 1'b1;
        end
      end
    end
  end

  reads_bounded :
  assert property (reads_in_flight <= ReadIds);

  // Match W bursts to AW lengths in either order
  int unsigned aw_beats_q[$];
  int unsigned w_beats_q[$];
  int unsigned w_beats;

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;

  always @(posedge clk) begin
    int unsigned expected;
    if (!rst_n) begin
      aw_beats_q.delete();
      w_beats_q.delete();
      w_beats <= 0;
    end else begin
      if (aw_fire) begin
        if (w_beats_q.size() != 0) begin
          expected = w_beats_q.pop_front();
          w_count_matches_awlen : assert (expected == 32'(m_axi_awlen) + 1);
        end else begin
          aw_beats_q.push_back(32'(m_axi_awlen) + 1);
        end
      end
      if (w_fire) begin
        if (aw_beats_q.size() != 0) begin
          expected = aw_beats_q[0];
          w_within_burst : assert (w_beats + 1 <= expected);
          wlast_on_last_beat : assert (m_axi_wlast == (w_beats + 1 == expected));
          if (m_axi_wlast) begin
            void'(aw_beats_q.pop_front());
          end
        end else if (m_axi_wlast) begin
          w_beats_q.push_back(w_beats + 1);
        end
        w_beats <= m_axi_wlast ? 0 : w_beats + 1;
      end
    end
  end

  // Walk reads take precedence: while a walk waits and a read ID is free,
  // no payload read is granted, and the walk is taken once the AR register
  // has room
  wire walk_waits = s_rd_valid[WalkClient] && (id_free != '0);

  walk_blocks_payload :
  assert property (walk_waits |-> (s_rd_ready & ~WalkMask) == '0);

  walk_served :
  assert property (walk_waits && ar_room |-> s_rd_ready[WalkClient]);

  // Clients hold their requests until taken
  for (genvar c = 0; c < READ_CLIENTS; c++) begin : g_client
    client_rd_stable :
    assert property (s_rd_valid[c] && !s_rd_ready[c] |=> s_rd_valid[c] && $stable(
        {s_rd_addr[c*48+:48], s_rd_len[c*8+:8], s_rd_tag[c*8+:8]}
    ));
  end

  // A grant goes only to a requesting client and only with a free ID
  grant_requested :
  assert property ((s_rd_ready & ~s_rd_valid) == '0 && $onehot0(s_rd_ready));

  grant_needs_id :
  assert property ((s_rd_ready & s_rd_valid) != '0 |-> id_free != '0);

  // Alternate payload grants while both clients wait. A client passed over by
  // one grant takes the next, so neither the requester nor the responder starves.
  localparam logic [READ_CLIENTS-1:0] PayloadMask = ~WalkMask;
  logic [READ_CLIENTS-1:0] passed_over;
  wire  [READ_CLIENTS-1:0] payload_grant = s_rd_valid & s_rd_ready & PayloadMask;

  always @(posedge clk) begin
    if (!rst_n) begin
      passed_over <= '0;
    end else begin
      for (int c = 0; c < READ_CLIENTS; c++) begin
        if (payload_grant[c]) begin
          passed_over[c] <= 1'b0;
        end else if (payload_grant != '0 && s_rd_valid[c] && PayloadMask[c]) begin
          passed_over[c] <= 1'b1;
        end
      end
    end
  end

  payload_alternates :
  assert property (payload_grant != '0 |-> (passed_over & ~payload_grant) == '0);

  payload_both_wait :
  cover property (payload_grant != '0 && (s_rd_valid & ~s_rd_ready & PayloadMask) != '0);

  // Cover the precedence case with a payload client waiting too
  walk_over_payload :
  cover property (walk_waits && (s_rd_valid & ~WalkMask) != '0 && s_rd_ready[WalkClient]);

endmodule

// Bind with the default client counts. Verilator 5.052 rejects a bind
// parameter override that names the target's own parameters.
bind cw_axm cw_axm_chk u_axm_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .s_rd_valid   (s_rd_valid),
    .s_rd_ready   (s_rd_ready),
    .s_rd_addr    (s_rd_addr),
    .s_rd_len     (s_rd_len),
    .s_rd_tag     (s_rd_tag),
    .id_free      (u_rd.free_reg),
    .ar_room      (u_rd.ar_slot_ready),
    .m_rd_valid   (m_rd_valid),
    .s_wr_awready (s_wr_awready),
    .s_wr_wready  (s_wr_wready),
    .m_wr_bvalid  (m_wr_bvalid)
);
