// Network port

module cw_net #(
    parameter integer PARTNER_REQ_FLITS = 64,
    parameter integer PARTNER_RSP_FLITS = 16
) (
    clk,
    rst_n,
    m_net_valid,
    m_net_data,
    m_net_vc,
    m_net_head,
    m_net_tail,
    m_net_abort,
    s_net_credit_valid,
    s_net_credit_vc,
    s_net_valid,
    s_net_data,
    s_net_vc,
    s_net_head,
    s_net_tail,
    s_net_abort,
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
    mon_req_valid,
    mon_req_data,
    mon_req_head,
    mon_req_tail,
    mon_req_abort,
    mon_rsp_valid,
    mon_rsp_head,
    mon_rsp_tail,
    mon_rsp_abort,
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
    abort_rx
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  // Egress pins
  output wire m_net_valid;
  output wire [CW_BEAT_W-1:0] m_net_data;
  output wire m_net_vc;
  output wire m_net_head;
  output wire m_net_tail;
  output wire m_net_abort;
  input wire s_net_credit_valid;
  input wire s_net_credit_vc;

  // Ingress pins
  input wire s_net_valid;
  input wire [CW_BEAT_W-1:0] s_net_data;
  input wire s_net_vc;
  input wire s_net_head;
  input wire s_net_tail;
  input wire s_net_abort;
  output wire m_net_credit_valid;
  output wire m_net_credit_vc;

  // Request VC source: requester
  input wire s_req_valid;
  output wire s_req_ready;
  input wire [CW_BEAT_W-1:0] s_req_data;
  input wire s_req_head;
  input wire s_req_tail;
  input wire s_req_abort;

  // Response VC source: completer
  input wire s_cmp_valid;
  output wire s_cmp_ready;
  input wire [CW_BEAT_W-1:0] s_cmp_data;
  input wire s_cmp_head;
  input wire s_cmp_tail;
  input wire s_cmp_abort;

  // Response VC source: responder
  input wire s_rsp_valid;
  output wire s_rsp_ready;
  input wire [CW_BEAT_W-1:0] s_rsp_data;
  input wire s_rsp_head;
  input wire s_rsp_tail;
  input wire s_rsp_abort;

  // Request VC buffer monitor
  output wire mon_req_valid;
  output wire [CW_BEAT_W-1:0] mon_req_data;
  output wire mon_req_head;
  output wire mon_req_tail;
  output wire mon_req_abort;

  // Response VC buffer monitor
  output wire mon_rsp_valid;
  output wire mon_rsp_head;
  output wire mon_rsp_tail;
  output wire mon_rsp_abort;

  // Completer request lane (put types)
  output wire m_cmpreq_valid;
  input wire m_cmpreq_ready;
  output wire [CW_BEAT_W-1:0] m_cmpreq_data;
  output wire m_cmpreq_head;
  output wire m_cmpreq_tail;
  output wire m_cmpreq_abort;

  // Responder (get and atomic requests)
  output wire m_rspreq_valid;
  input wire m_rspreq_ready;
  output wire [CW_BEAT_W-1:0] m_rspreq_data;
  output wire m_rspreq_head;
  output wire m_rspreq_tail;
  output wire m_rspreq_abort;

  // Completer response lane
  output wire m_cmprsp_valid;
  input wire m_cmprsp_ready;
  output wire [CW_BEAT_W-1:0] m_cmprsp_data;
  output wire m_cmprsp_head;
  output wire m_cmprsp_tail;
  output wire m_cmprsp_abort;

  // Cut or aborted packet received
  output wire abort_rx;

  localparam integer PARTNER_MAX_FLITS =
      (PARTNER_REQ_FLITS > PARTNER_RSP_FLITS) ? PARTNER_REQ_FLITS : PARTNER_RSP_FLITS;
  localparam integer CREDIT_W = $clog2(PARTNER_MAX_FLITS + 1);
  localparam integer REQ_ADDR_W = $clog2(2 * CW_INGRESS_REQ_FLITS);
  localparam integer RSP_ADDR_W = $clog2(2 * CW_INGRESS_RSP_FLITS);
  localparam integer DISCARD_COUNT_W = 4;

  wire                     req_src_valid;
  wire                     req_src_pop;
  wire [CW_NET_BEAT_W-1:0] req_src_beat;
  wire                     req_open;
  wire                     cmp_open;
  wire                     rsp_open;
  wire                     cmp_src_valid;
  wire                     cmp_src_pop;
  wire [CW_NET_BEAT_W-1:0] cmp_src_beat;
  wire                     rsp_src_valid;
  wire                     rsp_src_pop;
  wire [CW_NET_BEAT_W-1:0] rsp_src_beat;

  wire                     rsp_vc_valid;
  wire                     rsp_vc_pop;
  wire [CW_NET_BEAT_W-1:0] rsp_vc_beat;
  wire [     CREDIT_W-1:0] req_credit;
  wire [     CREDIT_W-1:0] rsp_credit;

  wire                     rx_req_valid;
  wire                     rx_rsp_valid;
  wire [    CW_BEAT_W-1:0] rx_data;
  wire                     rx_head;
  wire                     rx_tail;
  wire                     rx_abort;
  wire                     req_drop_free;
  wire                     rsp_drop_free;
  wire                     cut_rx;
  wire                     discard_rx;

  wire                     req_buf_valid;
  wire                     req_buf_ready;
  wire [    CW_BEAT_W-1:0] req_buf_data;
  wire                     req_buf_head;
  wire                     req_buf_tail;
  wire                     req_buf_abort;
  wire                     req_read_free;
  wire                     rsp_read_free;
  wire [     REQ_ADDR_W:0] req_occupancy;
  wire [     RSP_ADDR_W:0] rsp_occupancy;

  // Queue each source
  cw_net_src_fifo u_req_src (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (s_req_valid),
      .s_ready     (s_req_ready),
      .s_data      (s_req_data),
      .s_head      (s_req_head),
      .s_tail      (s_req_tail),
      .s_abort     (s_req_abort),
      .m_valid     (req_src_valid),
      .m_pop       (req_src_pop),
      .m_beat      (req_src_beat),
      .head_blocked(1'b0),
      .packet_open (req_open)
  );

  cw_net_src_fifo u_cmp_src (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (s_cmp_valid),
      .s_ready     (s_cmp_ready),
      .s_data      (s_cmp_data),
      .s_head      (s_cmp_head),
      .s_tail      (s_cmp_tail),
      .s_abort     (s_cmp_abort),
      .m_valid     (cmp_src_valid),
      .m_pop       (cmp_src_pop),
      .m_beat      (cmp_src_beat),
      .head_blocked(rsp_open),
      .packet_open (cmp_open)
  );

  cw_net_src_fifo u_rsp_src (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (s_rsp_valid),
      .s_ready     (s_rsp_ready),
      .s_data      (s_rsp_data),
      .s_head      (s_rsp_head),
      .s_tail      (s_rsp_tail),
      .s_abort     (s_rsp_abort),
      .m_valid     (rsp_src_valid),
      .m_pop       (rsp_src_pop),
      .m_beat      (rsp_src_beat),
      .head_blocked(cmp_open),
      .packet_open (rsp_open)
  );

  // Arbitrate response VC packets
  cw_net_src_arb #(
      .N(2)
  ) u_rsp_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid({rsp_src_valid, cmp_src_valid}),
      .s_pop  ({rsp_src_pop, cmp_src_pop}),
      .s_beat ({rsp_src_beat, cmp_src_beat}),
      .m_valid(rsp_vc_valid),
      .m_pop  (rsp_vc_pop),
      .m_beat (rsp_vc_beat)
  );

  // Arbitrate flits between VCs
  // The request VC has one source.
  cw_net_vc_arb #(
      .PARTNER_REQ_FLITS(PARTNER_REQ_FLITS),
      .PARTNER_RSP_FLITS(PARTNER_RSP_FLITS),
      .CREDIT_W         (CREDIT_W)
  ) u_vc_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (req_src_valid),
      .req_pop       (req_src_pop),
      .req_beat      (req_src_beat),
      .rsp_valid     (rsp_vc_valid),
      .rsp_pop       (rsp_vc_pop),
      .rsp_beat      (rsp_vc_beat),
      .s_credit_valid(s_net_credit_valid),
      .s_credit_vc   (s_net_credit_vc),
      .m_net_valid   (m_net_valid),
      .m_net_data    (m_net_data),
      .m_net_vc      (m_net_vc),
      .m_net_head    (m_net_head),
      .m_net_tail    (m_net_tail),
      .m_net_abort   (m_net_abort),
      .req_credit    (req_credit),
      .rsp_credit    (rsp_credit)
  );

  // Register and filter ingress beats
  cw_net_rx u_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_net_valid  (s_net_valid),
      .s_net_data   (s_net_data),
      .s_net_vc     (s_net_vc),
      .s_net_head   (s_net_head),
      .s_net_tail   (s_net_tail),
      .s_net_abort  (s_net_abort),
      .m_req_valid  (rx_req_valid),
      .m_rsp_valid  (rx_rsp_valid),
      .m_data       (rx_data),
      .m_head       (rx_head),
      .m_tail       (rx_tail),
      .m_abort      (rx_abort),
      .req_drop_free(req_drop_free),
      .rsp_drop_free(rsp_drop_free),
      .abort_rx     (cut_rx)
  );

  // Monitor request VC writes
  assign mon_req_valid = rx_req_valid;
  assign mon_req_data  = rx_data;
  assign mon_req_head  = rx_head;
  assign mon_req_tail  = rx_tail;
  assign mon_req_abort = rx_abort;
  assign mon_rsp_valid = rx_rsp_valid;
  assign mon_rsp_head  = rx_head;
  assign mon_rsp_tail  = rx_tail;
  assign mon_rsp_abort = rx_abort;

  // Buffer each VC
  cw_net_rx_buf #(
      .FLITS(CW_INGRESS_REQ_FLITS)
  ) u_req_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (rx_req_valid),
      .s_data   (rx_data),
      .s_head   (rx_head),
      .s_tail   (rx_tail),
      .s_abort  (rx_abort),
      .m_valid  (req_buf_valid),
      .m_ready  (req_buf_ready),
      .m_data   (req_buf_data),
      .m_head   (req_buf_head),
      .m_tail   (req_buf_tail),
      .m_abort  (req_buf_abort),
      .flit_free(req_read_free),
      .occupancy(req_occupancy)
  );

  cw_net_rx_buf #(
      .FLITS(CW_INGRESS_RSP_FLITS)
  ) u_rsp_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (rx_rsp_valid),
      .s_data   (rx_data),
      .s_head   (rx_head),
      .s_tail   (rx_tail),
      .s_abort  (rx_abort),
      .m_valid  (m_cmprsp_valid),
      .m_ready  (m_cmprsp_ready),
      .m_data   (m_cmprsp_data),
      .m_head   (m_cmprsp_head),
      .m_tail   (m_cmprsp_tail),
      .m_abort  (m_cmprsp_abort),
      .flit_free(rsp_read_free),
      .occupancy(rsp_occupancy)
  );

  // Route request VC packets
  cw_net_req_demux u_req_demux (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (req_buf_valid),
      .s_ready    (req_buf_ready),
      .s_data     (req_buf_data),
      .s_head     (req_buf_head),
      .s_tail     (req_buf_tail),
      .s_abort    (req_buf_abort),
      .m_cmp_valid(m_cmpreq_valid),
      .m_cmp_ready(m_cmpreq_ready),
      .m_cmp_data (m_cmpreq_data),
      .m_cmp_head (m_cmpreq_head),
      .m_cmp_tail (m_cmpreq_tail),
      .m_cmp_abort(m_cmpreq_abort),
      .m_rsp_valid(m_rspreq_valid),
      .m_rsp_ready(m_rspreq_ready),
      .m_rsp_data (m_rspreq_data),
      .m_rsp_head (m_rspreq_head),
      .m_rsp_tail (m_rspreq_tail),
      .m_rsp_abort(m_rspreq_abort),
      .discard    (discard_rx)
  );

  // Merge cut and discard events
  reg  [DISCARD_COUNT_W-1:0] discard_pending_reg;
  wire                       discard_due = (discard_pending_reg != {DISCARD_COUNT_W{1'b0}});

  // A discard that meets a cut waits for a free cycle so both are counted. The count
  // saturates, which only a peer cutting a packet every cycle for a long time can reach.
  always @(posedge clk) begin
    if (!rst_n) begin
      discard_pending_reg <= {DISCARD_COUNT_W{1'b0}};
    end else if (cut_rx && discard_rx) begin
      if (discard_pending_reg != {DISCARD_COUNT_W{1'b1}}) begin
        discard_pending_reg <= discard_pending_reg + 4'd1;
      end
    end else if (!cut_rx && !discard_rx && discard_due) begin
      discard_pending_reg <= discard_pending_reg - 4'd1;
    end
  end

  assign abort_rx = cut_rx || discard_rx || discard_due;

  // Return credits to the partner
  cw_net_credit_ret #(
      .REQ_FLITS(CW_INGRESS_REQ_FLITS),
      .RSP_FLITS(CW_INGRESS_RSP_FLITS)
  ) u_credit_ret (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_read_free (req_read_free),
      .req_drop_free (req_drop_free),
      .rsp_read_free (rsp_read_free),
      .rsp_drop_free (rsp_drop_free),
      .m_credit_valid(m_net_credit_valid),
      .m_credit_vc   (m_net_credit_vc)
  );

  // Credit counts and occupancy are read only by the bound checker, and the request VC has
  // no second source to block.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_observed = ^{req_open, req_credit, rsp_credit, req_occupancy, rsp_occupancy};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
