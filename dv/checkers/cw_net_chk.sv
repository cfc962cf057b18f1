// Network port checker

module cw_net_chk #(
    parameter integer PARTNER_REQ_FLITS = 64,
    parameter integer PARTNER_RSP_FLITS = 16,
    parameter integer CREDIT_W = 7,
    parameter integer REQ_BEATS = 128,
    parameter integer RSP_BEATS = 32
) (
    clk,
    rst_n,
    m_net_valid,
    m_net_vc,
    m_net_head,
    m_net_tail,
    m_net_abort,
    s_net_credit_valid,
    s_net_credit_vc,
    s_net_valid,
    s_net_vc,
    s_net_head,
    m_net_credit_valid,
    m_net_credit_vc,
    s_req_valid,
    s_req_ready,
    s_req_data,
    s_req_head,
    s_req_tail,
    s_req_abort,
    s_cmp_valid,
    s_cmp_ready,
    s_cmp_data,
    s_cmp_head,
    s_cmp_tail,
    s_cmp_abort,
    s_rsp_valid,
    s_rsp_ready,
    s_rsp_data,
    s_rsp_head,
    s_rsp_tail,
    s_rsp_abort,
    m_cmpreq_valid,
    m_cmpreq_ready,
    m_cmpreq_data,
    m_cmpreq_head,
    m_cmpreq_tail,
    m_cmpreq_abort,
    m_rspreq_valid,
    m_rspreq_ready,
    m_rspreq_data,
    m_rspreq_head,
    m_rspreq_tail,
    m_rspreq_abort,
    m_cmprsp_valid,
    m_cmprsp_ready,
    m_cmprsp_data,
    m_cmprsp_head,
    m_cmprsp_tail,
    m_cmprsp_abort,
    req_credit,
    rsp_credit,
    req_occupancy,
    rsp_occupancy,
    req_src_valid,
    req_src_pop,
    req_src_head,
    cmp_src_valid,
    cmp_src_pop,
    cmp_src_head,
    rsp_src_valid,
    rsp_src_pop,
    rsp_src_head
);

  `include "cw_rma_defs.vh"

  localparam integer REQ_ADDR_W = $clog2(2 * CW_INGRESS_REQ_FLITS);
  localparam integer RSP_ADDR_W = $clog2(2 * CW_INGRESS_RSP_FLITS);

  input wire clk;
  input wire rst_n;

  input wire m_net_valid;
  input wire m_net_vc;
  input wire m_net_head;
  input wire m_net_tail;
  input wire m_net_abort;
  input wire s_net_credit_valid;
  input wire s_net_credit_vc;

  input wire s_net_valid;
  input wire s_net_vc;
  input wire s_net_head;
  input wire m_net_credit_valid;
  input wire m_net_credit_vc;

  input wire s_req_valid;
  input wire s_req_ready;
  input wire [CW_BEAT_W-1:0] s_req_data;
  input wire s_req_head;
  input wire s_req_tail;
  input wire s_req_abort;

  input wire s_cmp_valid;
  input wire s_cmp_ready;
  input wire [CW_BEAT_W-1:0] s_cmp_data;
  input wire s_cmp_head;
  input wire s_cmp_tail;
  input wire s_cmp_abort;

  input wire s_rsp_valid;
  input wire s_rsp_ready;
  input wire [CW_BEAT_W-1:0] s_rsp_data;
  input wire s_rsp_head;
  input wire s_rsp_tail;
  input wire s_rsp_abort;

  input wire m_cmpreq_valid;
  input wire m_cmpreq_ready;
  input wire [CW_BEAT_W-1:0] m_cmpreq_data;
  input wire m_cmpreq_head;
  input wire m_cmpreq_tail;
  input wire m_cmpreq_abort;

  input wire m_rspreq_valid;
  input wire m_rspreq_ready;
  input wire [CW_BEAT_W-1:0] m_rspreq_data;
  input wire m_rspreq_head;
  input wire m_rspreq_tail;
  input wire m_rspreq_abort;

  input wire m_cmprsp_valid;
  input wire m_cmprsp_ready;
  input wire [CW_BEAT_W-1:0] m_cmprsp_data;
  input wire m_cmprsp_head;
  input wire m_cmprsp_tail;
  input wire m_cmprsp_abort;

  input wire [CREDIT_W-1:0] req_credit;
  input wire [CREDIT_W-1:0] rsp_credit;
  input wire [REQ_ADDR_W:0] req_occupancy;
  input wire [RSP_ADDR_W:0] rsp_occupancy;

  // Source queue heads at the egress arbiters
  input wire req_src_valid;
  input wire req_src_pop;
  input wire req_src_head;
  input wire cmp_src_valid;
  input wire cmp_src_pop;
  input wire cmp_src_head;
  input wire rsp_src_valid;
  input wire rsp_src_pop;
  input wire rsp_src_head;

  // Track egress framing
  logic       tx_second;
  logic [1:0] tx_open;
  int         req_model;
  int         rsp_model;
  logic       tx_start;

  assign tx_start = m_net_valid && !tx_second;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_second <= 1'b0;
      tx_open   <= 2'b00;
    end else if (m_net_valid) begin
      tx_second <= !tx_second;
      if (m_net_tail) begin
        tx_open[m_net_vc] <= 1'b0;
      end else if (m_net_head) begin
        tx_open[m_net_vc] <= 1'b1;
      end
    end
  end

  // Model egress credits from the pins
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_model <= PARTNER_REQ_FLITS;
      rsp_model <= PARTNER_RSP_FLITS;
    end else begin
      req_model <= req_model - int'(tx_start && !m_net_vc) +
          int'(s_net_credit_valid && !s_net_credit_vc);
      rsp_model <= rsp_model - int'(tx_start && m_net_vc) +
          int'(s_net_credit_valid && s_net_credit_vc);
    end
  end

  a_req_credit_low :
  assert property (@(posedge clk) disable iff (!rst_n) req_model >= 0);
  a_rsp_credit_low :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_model >= 0);
  a_req_credit_high :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(req_credit) <= PARTNER_REQ_FLITS && req_model <= PARTNER_REQ_FLITS);
  a_rsp_credit_high :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(rsp_credit) <= PARTNER_RSP_FLITS && rsp_model <= PARTNER_RSP_FLITS);

  // The counter may lag the pins by the credit input register only
  a_req_credit_lag :
  assert property (@(posedge clk) disable iff (!rst_n) int'(req_credit) <= req_model);
  a_rsp_credit_lag :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rsp_credit) <= rsp_model);

  // Check flit framing on the link
  a_flit_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_start |=> m_net_valid && (m_net_vc == $past(
      m_net_vc
  )));
  a_head_first :
  assert property (@(posedge clk) disable iff (!rst_n) m_net_valid && m_net_head |-> !tx_second);
  a_tail_second :
  assert property (@(posedge clk) disable iff (!rst_n) m_net_valid && m_net_tail |-> tx_second);
  a_abort_tail :
  assert property (@(posedge clk) disable iff (!rst_n) m_net_valid && m_net_abort |-> m_net_tail);
  a_head_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_net_valid && m_net_head |-> !tx_open[m_net_vc]);
  a_body_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_start && !m_net_head |-> tx_open[m_net_vc]);

  // Bound ingress occupancy
  a_req_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) int'(req_occupancy) <= REQ_BEATS);
  a_rsp_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rsp_occupancy) <= RSP_BEATS);

  // Return no more credits than flits received
  int rx_flits[2];
  int credits_out[2];
  logic rx_second;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_second   <= 1'b0;
      rx_flits    <= '{0, 0};
      credits_out <= '{0, 0};
    end else begin
      if (s_net_valid) begin
        rx_second <= s_net_head ? 1'b1 : !rx_second;
        if (rx_second && !s_net_head) begin
          rx_flits[s_net_vc] <= rx_flits[s_net_vc] + 1;
        end
      end
      if (m_net_credit_valid) begin
        credits_out[m_net_credit_vc] <= credits_out[m_net_credit_vc] + 1;
      end
    end
  end

  a_credit_req_excess :
  assert property (@(posedge clk) disable iff (!rst_n) credits_out[0] <= rx_flits[0]);
  a_credit_rsp_excess :
  assert property (@(posedge clk) disable iff (!rst_n) credits_out[1] <= rx_flits[1]);

  // Hold ports quiet in reset
  a_no_credit_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_net_credit_valid);
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_req_ready && !s_cmp_ready && !s_rsp_ready);

  // Check the source handshakes
  logic [2:0] src_second;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      src_second <= 3'b000;
    end else begin
      if (s_req_valid && s_req_ready) src_second[0] <= !src_second[0];
      if (s_cmp_valid && s_cmp_ready) src_second[1] <= !src_second[1];
      if (s_rsp_valid && s_rsp_ready) src_second[2] <= !src_second[2];
    end
  end

  a_req_src_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_req_valid && !s_req_ready |=>
      s_req_valid && $stable(
      {s_req_data, s_req_head, s_req_tail, s_req_abort}
  ));
  a_cmp_src_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_cmp_valid && !s_cmp_ready |=>
      s_cmp_valid && $stable(
      {s_cmp_data, s_cmp_head, s_cmp_tail, s_cmp_abort}
  ));
  a_rsp_src_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rsp_valid && !s_rsp_ready |=>
      s_rsp_valid && $stable(
      {s_rsp_data, s_rsp_head, s_rsp_tail, s_rsp_abort}
  ));

  a_req_src_second :
  assert property (@(posedge clk) disable iff (!rst_n) src_second[0] |-> s_req_valid && s_req_ready);
  a_cmp_src_second :
  assert property (@(posedge clk) disable iff (!rst_n) src_second[1] |-> s_cmp_valid && s_cmp_ready);
  a_rsp_src_second :
  assert property (@(posedge clk) disable iff (!rst_n) src_second[2] |-> s_rsp_valid && s_rsp_ready);

  a_req_src_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_req_valid |-> (!s_req_head || !src_second[0]) && (!s_req_tail || src_second[0]) &&
      (!s_req_abort || s_req_tail));
  a_cmp_src_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_cmp_valid |-> (!s_cmp_head || !src_second[1]) && (!s_cmp_tail || src_second[1]) &&
      (!s_cmp_abort || s_cmp_tail));
  a_rsp_src_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rsp_valid |-> (!s_rsp_head || !src_second[2]) && (!s_rsp_tail || src_second[2]) &&
      (!s_rsp_abort || s_rsp_tail));

  // Check the read-side streams
  a_cmpreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cmpreq_valid && !m_cmpreq_ready |=>
      m_cmpreq_valid && $stable(
      {m_cmpreq_data, m_cmpreq_head, m_cmpreq_tail, m_cmpreq_abort}
  ));
  a_rspreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rspreq_valid && !m_rspreq_ready |=>
      m_rspreq_valid && $stable(
      {m_rspreq_data, m_rspreq_head, m_rspreq_tail, m_rspreq_abort}
  ));
  a_cmprsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cmprsp_valid && !m_cmprsp_ready |=>
      m_cmprsp_valid && $stable(
      {m_cmprsp_data, m_cmprsp_head, m_cmprsp_tail, m_cmprsp_abort}
  ));
  a_req_route_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_cmpreq_valid && m_rspreq_valid));

  // Route only known request types, and body beats only inside a routed packet
  logic [CW_PKT_TYPE_W-1:0] cmpreq_type;
  logic [CW_PKT_TYPE_W-1:0] rspreq_type;
  logic [1:0] route_open;

  assign cmpreq_type = m_cmpreq_data[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W];
  assign rspreq_type = m_rspreq_data[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      route_open <= 2'b00;
    end else begin
      if (m_cmpreq_valid && m_cmpreq_ready) route_open[0] <= !m_cmpreq_tail;
      if (m_rspreq_valid && m_rspreq_ready) route_open[1] <= !m_rspreq_tail;
    end
  end

  a_cmpreq_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cmpreq_valid && m_cmpreq_head |-> (cmpreq_type <= CW_PKT_NTF_PUT) || (cmpreq_type == CW_PKT_SEND));
  a_rspreq_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rspreq_valid && m_rspreq_head |->
      rspreq_type == CW_PKT_GET_REQ || rspreq_type == CW_PKT_AMO_REQ);
  a_cmpreq_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cmpreq_valid && !m_cmpreq_head |-> route_open[0]);
  a_rspreq_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rspreq_valid && !m_rspreq_head |-> route_open[1]);

  // Alternate the completer and the responder packet by packet when both wait
  logic rsp_arb_started;
  logic rsp_arb_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_arb_started <= 1'b0;
      rsp_arb_last    <= 1'b0;
    end else if (u_rsp_arb.start) begin
      rsp_arb_started <= 1'b1;
      rsp_arb_last    <= u_rsp_arb.grant[1];
    end
  end

  a_rsp_vc_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_rsp_arb.start |-> $onehot(u_rsp_arb.grant));
  a_rsp_vc_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_rsp_arb.start && rsp_arb_started && (u_rsp_arb.s_valid == 2'b11) |->
      u_rsp_arb.grant[1] != rsp_arb_last);

  // Measure each source's wait at the egress arbiters
  localparam integer SOURCES = 3;
  localparam integer SRC_REQ = 0;
  localparam integer SRC_CMP = 1;
  localparam integer SRC_RSP = 2;
  localparam integer WAIT_LIMIT = 64;

  logic [SOURCES-1:0] head_waiting;
  logic [SOURCES-1:0] head_taken;
  logic [SOURCES-1:0] head_credit;
  int                 wait_all     [SOURCES];
  int                 wait_credit  [SOURCES];
  int                 wait_all_max [SOURCES];
  int                 wait_credit_max[SOURCES];

  assign head_waiting = {rsp_src_valid && rsp_src_head, cmp_src_valid && cmp_src_head,
                         req_src_valid && req_src_head};
  assign head_taken = {rsp_src_pop, cmp_src_pop, req_src_pop} & head_waiting;
  assign head_credit = {rsp_credit != 0, rsp_credit != 0, req_credit != 0};

  // Count every cycle a head is held, and separately those in which its VC had a credit
  always_ff @(posedge clk) begin
    for (int source = 0; source < SOURCES; source++) begin
      if (!rst_n || !head_waiting[source] || head_taken[source]) begin
        wait_all[source]    <= 0;
        wait_credit[source] <= 0;
      end else begin
        wait_all[source]    <= wait_all[source] + 1;
        wait_credit[source] <= wait_credit[source] + int'(head_credit[source]);
      end
    end
  end

  // Keep the longest waits of the whole run, across resets
  initial begin
    for (int source = 0; source < SOURCES; source++) begin
      wait_all_max[source]    = 0;
      wait_credit_max[source] = 0;
    end
  end

  always @(posedge clk) begin
    for (int source = 0; source < SOURCES; source++) begin
      if (rst_n && head_taken[source]) begin
        if (wait_all[source] > wait_all_max[source]) wait_all_max[source] <= wait_all[source];
        if (wait_credit[source] > wait_credit_max[source])
          wait_credit_max[source] <= wait_credit[source];
      end
    end
  end

  a_req_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_credit[SRC_REQ] <= WAIT_LIMIT);
  a_cmp_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_credit[SRC_CMP] <= WAIT_LIMIT);
  a_rsp_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_credit[SRC_RSP] <= WAIT_LIMIT);

  final
    $display("EGRESS_WAIT %m request %0d/%0d completer %0d/%0d responder %0d/%0d",
             wait_credit_max[SRC_REQ], wait_all_max[SRC_REQ], wait_credit_max[SRC_CMP],
             wait_all_max[SRC_CMP], wait_credit_max[SRC_RSP], wait_all_max[SRC_RSP]);

endmodule

bind cw_net cw_net_chk #(
    .PARTNER_REQ_FLITS(PARTNER_REQ_FLITS),
    .PARTNER_RSP_FLITS(PARTNER_RSP_FLITS),
    .CREDIT_W         (CREDIT_W),
    .REQ_BEATS        (2 * CW_INGRESS_REQ_FLITS),
    .RSP_BEATS        (2 * CW_INGRESS_RSP_FLITS)
) u_cw_net_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .m_net_valid       (m_net_valid),
    .m_net_vc          (m_net_vc),
    .m_net_head        (m_net_head),
    .m_net_tail        (m_net_tail),
    .m_net_abort       (m_net_abort),
    .s_net_credit_valid(s_net_credit_valid),
    .s_net_credit_vc   (s_net_credit_vc),
    .s_net_valid       (s_net_valid),
    .s_net_vc          (s_net_vc),
    .s_net_head        (s_net_head),
    .m_net_credit_valid(m_net_credit_valid),
    .m_net_credit_vc   (m_net_credit_vc),
    .s_req_valid       (s_req_valid),
    .s_req_ready       (s_req_ready),
    .s_req_data        (s_req_data),
    .s_req_head        (s_req_head),
    .s_req_tail        (s_req_tail),
    .s_req_abort       (s_req_abort),
    .s_cmp_valid       (s_cmp_valid),
    .s_cmp_ready       (s_cmp_ready),
    .s_cmp_data        (s_cmp_data),
    .s_cmp_head        (s_cmp_head),
    .s_cmp_tail        (s_cmp_tail),
    .s_cmp_abort       (s_cmp_abort),
    .s_rsp_valid       (s_rsp_valid),
    .s_rsp_ready       (s_rsp_ready),
    .s_rsp_data        (s_rsp_data),
    .s_rsp_head        (s_rsp_head),
    .s_rsp_tail        (s_rsp_tail),
    .s_rsp_abort       (s_rsp_abort),
    .m_cmpreq_valid    (m_cmpreq_valid),
    .m_cmpreq_ready    (m_cmpreq_ready),
    .m_cmpreq_data     (m_cmpreq_data),
    .m_cmpreq_head     (m_cmpreq_head),
    .m_cmpreq_tail     (m_cmpreq_tail),
    .m_cmpreq_abort    (m_cmpreq_abort),
    .m_rspreq_valid    (m_rspreq_valid),
    .m_rspreq_ready    (m_rspreq_ready),
    .m_rspreq_data     (m_rspreq_data),
    .m_rspreq_head     (m_rspreq_head),
    .m_rspreq_tail     (m_rspreq_tail),
    .m_rspreq_abort    (m_rspreq_abort),
    .m_cmprsp_valid    (m_cmprsp_valid),
    .m_cmprsp_ready    (m_cmprsp_ready),
    .m_cmprsp_data     (m_cmprsp_data),
    .m_cmprsp_head     (m_cmprsp_head),
    .m_cmprsp_tail     (m_cmprsp_tail),
    .m_cmprsp_abort    (m_cmprsp_abort),
    .req_credit        (req_credit),
    .rsp_credit        (rsp_credit),
    .req_occupancy     (req_occupancy),
    .rsp_occupancy     (rsp_occupancy),
    .req_src_valid     (req_src_valid),
    .req_src_pop       (req_src_pop),
    .req_src_head      (req_src_beat[CW_BEAT_W]),
    .cmp_src_valid     (cmp_src_valid),
    .cmp_src_pop       (cmp_src_pop),
    .cmp_src_head      (cmp_src_beat[CW_BEAT_W]),
    .rsp_src_valid     (rsp_src_valid),
    .rsp_src_pop       (rsp_src_pop),
    .rsp_src_head      (rsp_src_beat[CW_BEAT_W])
);
