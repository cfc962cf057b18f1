// Completer

module cw_cmp (
    clk,
    rst_n,
    node_id,
    global_enable,
    ctx_enable,
    ctx_priv,
    ctx_incarnation,
    mon_req_valid,
    mon_req_data,
    mon_req_head,
    mon_req_tail,
    mon_req_abort,
    mon_rsp_valid,
    mon_rsp_head,
    mon_rsp_tail,
    mon_rsp_abort,
    s_req_valid,
    s_req_ready,
    s_req_data,
    s_req_head,
    s_req_tail,
    s_req_abort,
    s_rsp_valid,
    s_rsp_ready,
    s_rsp_data,
    s_rsp_head,
    s_rsp_tail,
    s_rsp_abort,
    m_wr_awvalid,
    m_wr_awready,
    m_wr_awaddr,
    m_wr_awlen,
    m_wr_awid,
    m_wr_wvalid,
    m_wr_wready,
    m_wr_wdata,
    m_wr_wstrb,
    m_wr_wlast,
    s_wr_bvalid,
    s_wr_bid,
    s_wr_bresp,
    m_rw_awvalid,
    m_rw_awready,
    m_rw_awaddr,
    m_rw_awlen,
    m_rw_awid,
    m_rw_wvalid,
    m_rw_wready,
    m_rw_wdata,
    m_rw_wstrb,
    m_rw_wlast,
    s_rw_bvalid,
    s_rw_bid,
    s_rw_bresp,
    m_clm_valid,
    m_clm_kind,
    m_clm_tag,
    m_clm_gen,
    m_clm_err,
    m_clm_value,
    m_clm_ofs,
    s_clm_res_valid,
    s_clm_res_ok,
    s_clm_res_addr,
    s_clm_res_ctx,
    m_wdone_valid,
    m_wdone_tag,
    m_wdone_gen,
    m_wdone_bytes,
    m_wdone_err,
    m_pkt_valid,
    m_pkt_ready,
    m_pkt_data,
    m_pkt_head,
    m_pkt_tail,
    m_pkt_abort,
    nack_tx,
    ack_rx,
    stale_drop,
    late_drop,
    nack_rx_valid,
    nack_rx_code,
    nack_rx_ctx,
    nack_rx_node,
    nack_rx_cmd,
    nack_rx_addr,
    m_qlk_valid,
    m_qlk_ready,
    m_qlk_page,
    m_qlk_ctx,
    m_qlk_read,
    m_qlk_write,
    s_qres_valid,
    s_qres_ready,
    s_qres_frame,
    s_qres_fault,
    s_qres_epoch,
    m_qrel_valid,
    m_qrel_epoch,
    m_rlk_valid,
    m_rlk_ready,
    m_rlk_page,
    m_rlk_ctx,
    m_rlk_read,
    m_rlk_write,
    s_rres_valid,
    s_rres_ready,
    s_rres_frame,
    s_rres_fault,
    s_rres_epoch,
    m_rrel_valid,
    m_rrel_epoch,
    s_clm_res_bypass,
    m_ntf_valid,
    m_ntf_ready,
    m_ntf_ctx,
    m_ntf_irq,
    m_ntf_entry,
    m_ntf_rec,
    m_ntf_rec_addr,
    m_slot_valid,
    m_slot_ready,
    m_slot_ctx,
    s_ans_valid,
    s_ans_code,
    s_ans_addr,
    s_ans_slot,
    s_ans_phase,
    m_mw_valid,
    m_mw_ready,
    m_mw_addr,
    m_mw_data,
    m_mw_strb,
    s_mw_done,
    s_mw_err,
    ctx_teardown,
    inb_epoch,
    inb_open
);

  `include "cw_rma_defs.vh"

  // Receive slots and records
  output wire m_ntf_rec;
  output wire [CW_ADDR_W-1:0] m_ntf_rec_addr;
  output wire m_slot_valid;
  input wire m_slot_ready;
  output wire [CW_CTX_W-1:0] m_slot_ctx;
  input wire s_ans_valid;
  input wire [CW_ERR_W-1:0] s_ans_code;
  input wire [CW_ADDR_W-1:0] s_ans_addr;
  input wire [CW_NE_SLOT_W-1:0] s_ans_slot;
  input wire s_ans_phase;

  input wire clk;
  input wire rst_n;

  // Configuration and context state
  input wire [CW_NODE_W-1:0] node_id;
  input wire global_enable;
  input wire [CW_NUM_CTX-1:0] ctx_enable;
  input wire [CW_NUM_CTX-1:0] ctx_priv;
  input wire [CW_NUM_CTX*CW_INC_W-1:0] ctx_incarnation;

  // Request VC ingress monitor
  input wire mon_req_valid;
  input wire [CW_BEAT_W-1:0] mon_req_data;
  input wire mon_req_head;
  input wire mon_req_tail;
  input wire mon_req_abort;

  // Response VC ingress monitor
  input wire mon_rsp_valid;
  input wire mon_rsp_head;
  input wire mon_rsp_tail;
  input wire mon_rsp_abort;

  // Request lane input
  input wire s_req_valid;
  output wire s_req_ready;
  input wire [CW_BEAT_W-1:0] s_req_data;
  input wire s_req_head;
  input wire s_req_tail;
  input wire s_req_abort;

  // Response lane input
  input wire s_rsp_valid;
  output wire s_rsp_ready;
  input wire [CW_BEAT_W-1:0] s_rsp_data;
  input wire s_rsp_head;
  input wire s_rsp_tail;
  input wire s_rsp_abort;

  // Request lane memory writes
  output wire m_wr_awvalid;
  input wire m_wr_awready;
  output wire [CW_ADDR_W-1:0] m_wr_awaddr;
  output wire [CW_AXI_LEN_W-1:0] m_wr_awlen;
  output wire [CW_WR_SUB_ID_W-1:0] m_wr_awid;
  output wire m_wr_wvalid;
  input wire m_wr_wready;
  output wire [CW_BEAT_W-1:0] m_wr_wdata;
  output wire [CW_STRB_W-1:0] m_wr_wstrb;
  output wire m_wr_wlast;
  input wire s_wr_bvalid;
  input wire [CW_WR_SUB_ID_W-1:0] s_wr_bid;
  input wire [CW_AXI_RESP_W-1:0] s_wr_bresp;

  // Response lane writes (sub-ID is the write slot)
  output wire m_rw_awvalid;
  input wire m_rw_awready;
  output wire [CW_ADDR_W-1:0] m_rw_awaddr;
  output wire [CW_AXI_LEN_W-1:0] m_rw_awlen;
  output wire [CW_WR_SUB_ID_W-1:0] m_rw_awid;
  output wire m_rw_wvalid;
  input wire m_rw_wready;
  output wire [CW_BEAT_W-1:0] m_rw_wdata;
  output wire [CW_STRB_W-1:0] m_rw_wstrb;
  output wire m_rw_wlast;
  input wire s_rw_bvalid;
  input wire [CW_WR_SUB_ID_W-1:0] s_rw_bid;
  input wire [CW_AXI_RESP_W-1:0] s_rw_bresp;

  // Get tracker claims and completions
  output wire m_clm_valid;
  output wire [CW_CLM_KIND_W-1:0] m_clm_kind;
  output wire [CW_TAG_W-1:0] m_clm_tag;
  output wire [CW_GEN_W-1:0] m_clm_gen;
  output wire [CW_ERR_W-1:0] m_clm_err;
  output wire [CW_WORD_W-1:0] m_clm_value;
  output wire [CW_OFS_W-1:0] m_clm_ofs;
  input wire s_clm_res_valid;
  input wire s_clm_res_ok;
  input wire [CW_ADDR_W-1:0] s_clm_res_addr;
  input wire [CW_CTX_W-1:0] s_clm_res_ctx;
  output wire m_wdone_valid;
  output wire [CW_TAG_W-1:0] m_wdone_tag;
  output wire [CW_GEN_W-1:0] m_wdone_gen;
  output wire [CW_LEN_W-1:0] m_wdone_bytes;
  output wire [CW_ERR_W-1:0] m_wdone_err;

  // ACK and NACK packets
  output wire m_pkt_valid;
  input wire m_pkt_ready;
  output wire [CW_BEAT_W-1:0] m_pkt_data;
  output wire m_pkt_head;
  output wire m_pkt_tail;
  output wire m_pkt_abort;

  // Events
  output wire nack_tx;
  output wire ack_rx;
  output wire stale_drop;
  output wire late_drop;
  output wire nack_rx_valid;
  output wire [CW_ERR_W-1:0] nack_rx_code;
  output wire [CW_CTX_W-1:0] nack_rx_ctx;
  output wire [CW_NODE_W-1:0] nack_rx_node;
  output wire [CW_CMD_W-1:0] nack_rx_cmd;
  output wire [CW_ADDR_W-1:0] nack_rx_addr;

  // Request lane translation
  output wire m_qlk_valid;
  input wire m_qlk_ready;
  output wire [CW_PAGE_NUM_W-1:0] m_qlk_page;
  output wire [CW_CTX_W-1:0] m_qlk_ctx;
  output wire m_qlk_read;
  output wire m_qlk_write;
  input wire s_qres_valid;
  output wire s_qres_ready;
  input wire [CW_FRAME_W-1:0] s_qres_frame;
  input wire s_qres_fault;
  input wire s_qres_epoch;
  output wire m_qrel_valid;
  output wire m_qrel_epoch;

  // Response lane translation
  output wire m_rlk_valid;
  input wire m_rlk_ready;
  output wire [CW_PAGE_NUM_W-1:0] m_rlk_page;
  output wire [CW_CTX_W-1:0] m_rlk_ctx;
  output wire m_rlk_read;
  output wire m_rlk_write;
  input wire s_rres_valid;
  output wire s_rres_ready;
  input wire [CW_FRAME_W-1:0] s_rres_frame;
  input wire s_rres_fault;
  input wire s_rres_epoch;
  output wire m_rrel_valid;
  output wire m_rrel_epoch;
  input wire s_clm_res_bypass;

  // Notification requests
  output wire m_ntf_valid;
  input wire m_ntf_ready;
  output wire [CW_CTX_W-1:0] m_ntf_ctx;
  output wire m_ntf_irq;
  output wire [CW_NE_W-1:0] m_ntf_entry;

  // Management register writes
  output wire m_mw_valid;
  input wire m_mw_ready;
  output wire [CW_REG_ADDR_W-1:0] m_mw_addr;
  output wire [CW_REG_DATA_W-1:0] m_mw_data;
  output wire [CW_REG_STRB_W-1:0] m_mw_strb;
  input wire s_mw_done;
  input wire s_mw_err;

  // Teardown
  input wire [CW_NUM_CTX-1:0] ctx_teardown;
  input wire inb_epoch;
  output wire [CW_INB_EPOCHS-1:0] inb_open;

  localparam integer SLOTS = CW_CMP_SLOTS;
  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer B_FIFO_DEPTH = SLOTS;
  localparam integer B_LEVEL_W = $clog2(B_FIFO_DEPTH + 1);
  localparam integer QUEUE_DEPTH = CW_CMP_QUEUE_DEPTH;
  localparam integer QUEUE_COUNT_W = $clog2(QUEUE_DEPTH) + 1;
  localparam integer LANE_W = $clog2(CW_STRB_W);
  localparam integer BEATS_W = CW_LEN_W - LANE_W;
  localparam integer AVAIL_W = $clog2(CW_INGRESS_REQ_FLITS * (CW_FLIT_W / CW_BEAT_W) + 1);
  localparam integer CHUNK_COUNT_W = $clog2(CW_CHUNK_BEATS) + 1;
  localparam integer RELEASE_COUNT_W = 8;
  localparam integer INBOUND_COUNT_W = 8;
  localparam integer ANS_OPEN_W = 3;

  // The B ID needs no check because write IDs carry one sub-ID.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, s_wr_bid};
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue levels, slot numbers and retire picks are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUEUE_COUNT_W-1:0] op_count;
  wire [CHUNK_COUNT_W-1:0] issue_beats;
  wire [SLOT_W-1:0] b_slot;
  wire b_queued;
  wire [B_LEVEL_W-1:0] b_level;
  wire retire_pick;
  wire [SLOT_W-1:0] retire_slot;
  wire [QUEUE_COUNT_W-1:0] lookup_count;
  wire lookup_ready;
  wire [RELEASE_COUNT_W-1:0] rel_pending0;
  wire [RELEASE_COUNT_W-1:0] rel_pending1;
  wire [INBOUND_COUNT_W-1:0] inb_count0;
  wire [INBOUND_COUNT_W-1:0] inb_count1;
  wire [QUEUE_COUNT_W-1:0] slot_count;
  wire [ANS_OPEN_W-1:0] ans_open;
  /* verilator lint_on UNUSEDSIGNAL */

  // Parse headers and queue operations
  wire pkt_finish;
  wire pkt_ended;
  wire pkt_cut;
  wire [AVAIL_W-1:0] pkt_avail;
  wire lookup_push;
  wire [CW_PAGE_NUM_W-1:0] lookup_page;
  wire [CW_CTX_W-1:0] lookup_ctx;
  wire slot_push;
  wire [CW_CTX_W-1:0] slot_ctx;
  wire charge_valid;
  wire charge_epoch;
  wire op_valid;
  wire op_pop;
  wire op_imm;
  wire [CW_ERR_W-1:0] op_err;
  wire [CW_ADDR_W-1:0] op_addr;
  wire [CW_LEN_W-1:0] op_len;
  wire [BEATS_W-1:0] op_beats;
  wire [LANE_W-1:0] op_last_lane;
  wire [CW_NODE_W-1:0] op_src_node;
  wire [CW_CTX_W-1:0] op_src_ctx;
  wire [CW_CTX_W-1:0] op_dst_ctx;
  wire [CW_INC_W-1:0] op_inc;
  wire [CW_CMD_W-1:0] op_cmd;
  wire [CW_TAG_W-1:0] op_tag;
  wire [CW_GEN_W-1:0] op_gen;
  wire op_xlat;
  wire op_slot;
  wire op_notify;
  wire op_ntf_put;
  wire op_mgmt;
  wire op_irq;
  wire op_epoch;
  wire [CW_NTF_EN_W-1:0] op_ntf_en;

  cw_cmp_parse u_parse (
      .clk          (clk),
      .rst_n        (rst_n),
      .global_enable(global_enable),
      .ctx_enable   (ctx_enable),
      .ctx_priv     (ctx_priv),
      .ctx_teardown (ctx_teardown),
      .inb_epoch    (inb_epoch),
      .mon_req_valid(mon_req_valid),
      .mon_req_data (mon_req_data),
      .mon_req_head (mon_req_head),
      .mon_req_tail (mon_req_tail),
      .mon_req_abort(mon_req_abort),
      .req_pop      (s_req_valid && s_req_ready),
      .pkt_finish   (pkt_finish),
      .pkt_ended    (pkt_ended),
      .pkt_cut      (pkt_cut),
      .pkt_avail    (pkt_avail),
      .lookup_push  (lookup_push),
      .lookup_page  (lookup_page),
      .lookup_ctx   (lookup_ctx),
      .slot_push    (slot_push),
      .slot_ctx     (slot_ctx),
      .charge_valid (charge_valid),
      .charge_epoch (charge_epoch),
      .op_valid     (op_valid),
      .op_pop       (op_pop),
      .op_imm       (op_imm),
      .op_err       (op_err),
      .op_addr      (op_addr),
      .op_len       (op_len),
      .op_beats     (op_beats),
      .op_last_lane (op_last_lane),
      .op_src_node  (op_src_node),
      .op_src_ctx   (op_src_ctx),
      .op_dst_ctx   (op_dst_ctx),
      .op_inc       (op_inc),
      .op_cmd       (op_cmd),
      .op_tag       (op_tag),
      .op_gen       (op_gen),
      .op_xlat      (op_xlat),
      .op_slot      (op_slot),
      .op_notify    (op_notify),
      .op_ntf_put   (op_ntf_put),
      .op_mgmt      (op_mgmt),
      .op_irq       (op_irq),
      .op_epoch     (op_epoch),
      .op_ntf_en    (op_ntf_en),
      .op_count     (op_count)
  );

  // Queue destination lookups
  // This queue is as deep as the operation queue because every queued operation can hold one.
  localparam integer LOOKUP_W = CW_PAGE_NUM_W + CW_CTX_W;

  wire [LOOKUP_W-1:0] lookup_head;
  wire lookup_valid;

  // An empty queue fills the head register directly to make a push visible in the next cycle.
  /* verilator lint_off PINCONNECTEMPTY */
  cw_ram_fifo #(
      .WIDTH   (LOOKUP_W),
      .DEPTH   (QUEUE_DEPTH),
      .CNT_W   (QUEUE_COUNT_W),
      .PREFETCH(0),
      .BYPASS  (1)
  ) u_lookup_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (lookup_push),
      .s_ready (lookup_ready),
      .s_data  ({lookup_page, lookup_ctx}),
      .m_valid (lookup_valid),
      .m_ready (m_qlk_valid && m_qlk_ready),
      .m_data  (lookup_head),
      .count   (lookup_count),
      .ram_read()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign m_qlk_valid = lookup_valid && rst_n;
  assign m_qlk_page  = lookup_head[CW_CTX_W+:CW_PAGE_NUM_W];
  assign m_qlk_ctx   = lookup_head[CW_CTX_W-1:0];
  assign m_qlk_read  = 1'b0;
  assign m_qlk_write = 1'b1;

  // Ask the receive unit for slots
  wire ans_valid;
  wire ans_ready;
  wire [CW_ERR_W-1:0] ans_code;
  wire [CW_ADDR_W-1:0] ans_addr;
  wire [CW_NE_SLOT_W-1:0] ans_slot;
  wire ans_phase;

  cw_cmp_recv u_recv (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_push    (slot_push),
      .req_ctx     (slot_ctx),
      .m_slot_valid(m_slot_valid),
      .m_slot_ready(m_slot_ready),
      .m_slot_ctx  (m_slot_ctx),
      .s_ans_valid (s_ans_valid),
      .s_ans_code  (s_ans_code),
      .s_ans_addr  (s_ans_addr),
      .s_ans_slot  (s_ans_slot),
      .s_ans_phase (s_ans_phase),
      .ans_valid   (ans_valid),
      .ans_ready   (ans_ready),
      .ans_code    (ans_code),
      .ans_addr    (ans_addr),
      .ans_slot    (ans_slot),
      .ans_phase   (ans_phase),
      .req_count   (slot_count),
      .ans_open    (ans_open)
  );

  // Write chunks
  wire slot_free;
  wire [SLOT_W-1:0] slot_next;
  wire issue_space;
  wire issue_valid;
  wire [SLOT_W-1:0] issue_slot;
  wire fail_valid;
  wire [SLOT_W-1:0] fail_slot;
  wire [SLOT_W-1:0] finish_slot;
  wire write_error;
  wire [CW_ERR_W-1:0] start_err;
  wire start_rec;
  wire start_hold;
  wire start_drop;
  wire value_valid;
  wire [CW_WORD_W+CW_AUX_W-1:0] value_data;

  cw_cmp_write u_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_req_valid     (s_req_valid),
      .s_req_ready     (s_req_ready),
      .s_req_data      (s_req_data),
      .s_req_head      (s_req_head),
      .s_req_tail      (s_req_tail),
      .s_req_abort     (s_req_abort),
      .op_valid        (op_valid),
      .op_pop          (op_pop),
      .op_imm          (op_imm),
      .op_err          (op_err),
      .op_addr         (op_addr),
      .op_beats        (op_beats),
      .op_last_lane    (op_last_lane),
      .op_xlat         (op_xlat),
      .op_slot         (op_slot),
      .op_no_write     (op_ntf_put || op_mgmt),
      .s_qres_valid    (s_qres_valid),
      .s_qres_ready    (s_qres_ready),
      .s_qres_frame    (s_qres_frame),
      .s_qres_fault    (s_qres_fault),
      .ans_valid       (ans_valid),
      .ans_ready       (ans_ready),
      .ans_code        (ans_code),
      .ans_addr        (ans_addr),
      .start_err       (start_err),
      .start_rec       (start_rec),
      .start_hold      (start_hold),
      .start_drop      (start_drop),
      .value_valid     (value_valid),
      .value_data      (value_data),
      .pkt_ended       (pkt_ended),
      .pkt_cut         (pkt_cut),
      .pkt_avail       (pkt_avail),
      .pkt_finish      (pkt_finish),
      .pkt_finish_slot (finish_slot),
      .slot_free       (slot_free),
      .slot_next       (slot_next),
      .issue_space     (issue_space),
      .issue_valid     (issue_valid),
      .issue_slot      (issue_slot),
      .issue_beats     (issue_beats),
      .fail_valid      (fail_valid),
      .fail_slot       (fail_slot),
      .write_error     (write_error),
      .write_error_slot(b_slot),
      .m_wr_awvalid    (m_wr_awvalid),
      .m_wr_awready    (m_wr_awready),
      .m_wr_awaddr     (m_wr_awaddr),
      .m_wr_awlen      (m_wr_awlen),
      .m_wr_wvalid     (m_wr_wvalid),
      .m_wr_wready     (m_wr_wready),
      .m_wr_wdata      (m_wr_wdata),
      .m_wr_wstrb      (m_wr_wstrb),
      .m_wr_wlast      (m_wr_wlast)
  );

  assign m_wr_awid = {CW_WR_SUB_ID_W{1'b0}};

  // Track slots and retire in order
  wire ret_valid;
  wire ret_ready;
  wire [CW_ERR_W-1:0] ret_err;
  wire [CW_CTX_W-1:0] ret_ctx;
  wire [CW_NODE_W-1:0] ret_src_node;
  wire [CW_CTX_W-1:0] ret_src_ctx;
  wire [CW_INC_W-1:0] ret_inc;
  wire [CW_CMD_W-1:0] ret_cmd;
  wire [CW_TAG_W-1:0] ret_tag;
  wire [CW_GEN_W-1:0] ret_gen;
  wire [CW_LEN_W-1:0] ret_len;
  wire [CW_ADDR_W-1:0] ret_addr;
  wire ret_epoch;
  wire ret_irq;
  wire [CW_NTF_EN_W-1:0] ret_ntf_en;
  wire ntf_load;
  wire ntf_epoch;
  wire ntf_taken_epoch;
  wire retire_rel_valid;
  wire retire_rel_epoch;

  cw_cmp_slot u_slot (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc           (op_pop),
      .slot_free       (slot_free),
      .slot_next       (slot_next),
      .alloc_err       (start_err),
      .alloc_ctx       (op_dst_ctx),
      .alloc_src_node  (op_src_node),
      .alloc_src_ctx   (op_src_ctx),
      .alloc_inc       (op_inc),
      .alloc_cmd       (op_cmd),
      .alloc_tag       (op_tag),
      .alloc_gen       (op_gen),
      .alloc_len       (op_len),
      .alloc_addr      (start_rec ? ans_addr : op_addr),
      .alloc_notify    (op_notify),
      .alloc_ntf_put   (op_ntf_put),
      .alloc_mgmt      (op_mgmt),
      .alloc_irq       (op_irq),
      .alloc_ntf_en    (op_ntf_en),
      .alloc_epoch     (op_epoch),
      .alloc_xlat      (start_hold),
      .alloc_xlat_epoch(s_qres_epoch),
      .alloc_rec       (start_rec),
      .alloc_rec_slot  (ans_slot),
      .alloc_rec_phase (ans_phase),
      .value_valid     (value_valid),
      .value_slot      (finish_slot),
      .value_data      (value_data),
      .issue_space     (issue_space),
      .issue_valid     (issue_valid),
      .issue_slot      (issue_slot),
      .fail_valid      (fail_valid),
      .fail_slot       (fail_slot),
      .close_valid     (pkt_finish),
      .close_slot      (finish_slot),
      .close_cut       (pkt_cut),
      .s_wr_bvalid     (s_wr_bvalid),
      .s_wr_bresp      (s_wr_bresp),
      .b_slot          (b_slot),
      .b_queued        (b_queued),
      .b_level         (b_level),
      .write_error     (write_error),
      .retire_pick     (retire_pick),
      .retire_slot     (retire_slot),
      .ret_valid       (ret_valid),
      .ret_ready       (ret_ready),
      .ret_err         (ret_err),
      .ret_ctx         (ret_ctx),
      .ret_src_node    (ret_src_node),
      .ret_src_ctx     (ret_src_ctx),
      .ret_inc         (ret_inc),
      .ret_cmd         (ret_cmd),
      .ret_tag         (ret_tag),
      .ret_gen         (ret_gen),
      .ret_len         (ret_len),
      .ret_addr        (ret_addr),
      .ret_epoch       (ret_epoch),
      .ret_irq         (ret_irq),
      .ret_ntf_en      (ret_ntf_en),
      .m_ntf_valid     (m_ntf_valid),
      .m_ntf_ready     (m_ntf_ready),
      .m_ntf_ctx       (m_ntf_ctx),
      .m_ntf_irq       (m_ntf_irq),
      .m_ntf_entry     (m_ntf_entry),
      .m_ntf_rec       (m_ntf_rec),
      .m_ntf_rec_addr  (m_ntf_rec_addr),
      .ntf_load        (ntf_load),
      .ntf_epoch       (ntf_epoch),
      .ntf_taken_epoch (ntf_taken_epoch),
      .m_mw_valid      (m_mw_valid),
      .m_mw_ready      (m_mw_ready),
      .m_mw_addr       (m_mw_addr),
      .m_mw_data       (m_mw_data),
      .m_mw_strb       (m_mw_strb),
      .s_mw_done       (s_mw_done),
      .s_mw_err        (s_mw_err),
      .rel_valid       (retire_rel_valid),
      .rel_epoch       (retire_rel_epoch)
  );

  // Release translations
  // An operation that writes nothing releases its translation at once.
  cw_cmp_release u_release (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (start_drop),
      .first_epoch (s_qres_epoch),
      .second_valid(retire_rel_valid),
      .second_epoch(retire_rel_epoch),
      .m_rel_valid (m_qrel_valid),
      .m_rel_epoch (m_qrel_epoch),
      .pending0    (rel_pending0),
      .pending1    (rel_pending1)
  );

  // Reply to the origin
  wire reply_sent;
  wire reply_epoch;

  cw_cmp_reply u_reply (
      .clk         (clk),
      .rst_n       (rst_n),
      .node_id     (node_id),
      .ret_valid   (ret_valid),
      .ret_ready   (ret_ready),
      .ret_err     (ret_err),
      .ret_ctx     (ret_ctx),
      .ret_src_node(ret_src_node),
      .ret_src_ctx (ret_src_ctx),
      .ret_inc     (ret_inc),
      .ret_cmd     (ret_cmd),
      .ret_tag     (ret_tag),
      .ret_gen     (ret_gen),
      .ret_len     (ret_len),
      .ret_addr    (ret_addr),
      .ret_epoch   (ret_epoch),
      .ret_irq     (ret_irq),
      .ret_ntf_en  (ret_ntf_en),
      .m_pkt_valid (m_pkt_valid),
      .m_pkt_ready (m_pkt_ready),
      .m_pkt_data  (m_pkt_data),
      .m_pkt_head  (m_pkt_head),
      .m_pkt_tail  (m_pkt_tail),
      .m_pkt_abort (m_pkt_abort),
      .nack_tx     (nack_tx),
      .sent_valid  (reply_sent),
      .sent_epoch  (reply_epoch)
  );

  // Count inbound work per epoch
  cw_epoch_count u_inbound (
      .clk         (clk),
      .rst_n       (rst_n),
      .charge_valid(charge_valid),
      .charge_epoch(charge_epoch),
      .extra_valid (ntf_load),
      .extra_epoch (ntf_epoch),
      .reply_valid (reply_sent),
      .reply_epoch (reply_epoch),
      .taken_valid (m_ntf_valid && m_ntf_ready),
      .taken_epoch (ntf_taken_epoch),
      .inb_open    (inb_open),
      .open0       (inb_count0),
      .open1       (inb_count1)
  );

  // Response lane
  cw_cmp_resp u_resp (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_enable      (ctx_enable),
      .ctx_incarnation (ctx_incarnation),
      .mon_rsp_valid   (mon_rsp_valid),
      .mon_rsp_head    (mon_rsp_head),
      .mon_rsp_tail    (mon_rsp_tail),
      .mon_rsp_abort   (mon_rsp_abort),
      .s_rsp_valid     (s_rsp_valid),
      .s_rsp_ready     (s_rsp_ready),
      .s_rsp_data      (s_rsp_data),
      .s_rsp_head      (s_rsp_head),
      .s_rsp_tail      (s_rsp_tail),
      .s_rsp_abort     (s_rsp_abort),
      .m_clm_valid     (m_clm_valid),
      .m_clm_kind      (m_clm_kind),
      .m_clm_tag       (m_clm_tag),
      .m_clm_gen       (m_clm_gen),
      .m_clm_err       (m_clm_err),
      .m_clm_value     (m_clm_value),
      .m_clm_ofs       (m_clm_ofs),
      .s_clm_res_valid (s_clm_res_valid),
      .s_clm_res_ok    (s_clm_res_ok),
      .s_clm_res_addr  (s_clm_res_addr),
      .s_clm_res_ctx   (s_clm_res_ctx),
      .s_clm_res_bypass(s_clm_res_bypass),
      .m_rlk_valid     (m_rlk_valid),
      .m_rlk_ready     (m_rlk_ready),
      .m_rlk_page      (m_rlk_page),
      .m_rlk_ctx       (m_rlk_ctx),
      .m_rlk_read      (m_rlk_read),
      .m_rlk_write     (m_rlk_write),
      .s_rres_valid    (s_rres_valid),
      .s_rres_ready    (s_rres_ready),
      .s_rres_frame    (s_rres_frame),
      .s_rres_fault    (s_rres_fault),
      .s_rres_epoch    (s_rres_epoch),
      .m_rrel_valid    (m_rrel_valid),
      .m_rrel_epoch    (m_rrel_epoch),
      .m_wdone_valid   (m_wdone_valid),
      .m_wdone_tag     (m_wdone_tag),
      .m_wdone_gen     (m_wdone_gen),
      .m_wdone_bytes   (m_wdone_bytes),
      .m_wdone_err     (m_wdone_err),
      .m_rw_awvalid    (m_rw_awvalid),
      .m_rw_awready    (m_rw_awready),
      .m_rw_awaddr     (m_rw_awaddr),
      .m_rw_awlen      (m_rw_awlen),
      .m_rw_awid       (m_rw_awid),
      .m_rw_wvalid     (m_rw_wvalid),
      .m_rw_wready     (m_rw_wready),
      .m_rw_wdata      (m_rw_wdata),
      .m_rw_wstrb      (m_rw_wstrb),
      .m_rw_wlast      (m_rw_wlast),
      .s_rw_bvalid     (s_rw_bvalid),
      .s_rw_bid        (s_rw_bid),
      .s_rw_bresp      (s_rw_bresp),
      .ack_rx          (ack_rx),
      .stale_drop      (stale_drop),
      .late_drop       (late_drop),
      .nack_rx_valid   (nack_rx_valid),
      .nack_rx_code    (nack_rx_code),
      .nack_rx_ctx     (nack_rx_ctx),
      .nack_rx_node    (nack_rx_node),
      .nack_rx_cmd     (nack_rx_cmd),
      .nack_rx_addr    (nack_rx_addr)
  );

endmodule
