// Requester

module cw_req (
    clk,
    rst_n,
    node_id,
    ctx_priv,
    ctx_incarnation,
    s_cmd_valid,
    s_cmd_ready,
    s_cmd_data,
    m_rd_valid,
    m_rd_ready,
    m_rd_addr,
    m_rd_len,
    m_rd_tag,
    s_rd_valid,
    s_rd_data,
    s_rd_resp,
    s_rd_last,
    s_rd_tag,
    m_pkt_valid,
    m_pkt_ready,
    m_pkt_data,
    m_pkt_head,
    m_pkt_tail,
    m_pkt_abort,
    tag_avail,
    tag_id,
    tag_gen,
    tag_take,
    tag_ctx,
    tag_cmd,
    tag_node,
    tag_peer_ctx,
    tag_addr,
    tag_len,
    tag_msg,
    tag_irq,
    tag_ntf_en,
    tag_sent_valid,
    tag_sent_tag,
    err_valid,
    err_code,
    err_ctx,
    err_node,
    err_cmd,
    err_addr,
    m_lk_valid,
    m_lk_ready,
    m_lk_page,
    m_lk_ctx,
    m_lk_read,
    m_lk_write,
    s_res_valid,
    s_res_ready,
    s_res_frame,
    s_res_fault,
    s_res_epoch,
    m_rel_valid,
    m_rel_epoch,
    tag_bypass,
    m_ntf_valid,
    m_ntf_ready,
    m_ntf_ctx,
    m_ntf_irq,
    m_ntf_entry,
    ctx_teardown,
    td_marker_done
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  // Configuration
  input wire [CW_NODE_W-1:0] node_id;
  input wire [CW_NUM_CTX-1:0] ctx_priv;
  input wire [CW_NUM_CTX*CW_INC_W-1:0] ctx_incarnation;

  // Commands
  input wire s_cmd_valid;
  output wire s_cmd_ready;
  input wire [CW_CQ_W-1:0] s_cmd_data;

  // Payload reads
  output wire m_rd_valid;
  input wire m_rd_ready;
  output wire [CW_ADDR_W-1:0] m_rd_addr;
  output wire [CW_AXI_LEN_W-1:0] m_rd_len;
  output wire [CW_RD_TAG_W-1:0] m_rd_tag;
  input wire s_rd_valid;
  input wire [CW_BEAT_W-1:0] s_rd_data;
  input wire [CW_AXI_RESP_W-1:0] s_rd_resp;
  input wire s_rd_last;
  input wire [CW_RD_TAG_W-1:0] s_rd_tag;

  // Request VC packets
  output wire m_pkt_valid;
  input wire m_pkt_ready;
  output wire [CW_BEAT_W-1:0] m_pkt_data;
  output wire m_pkt_head;
  output wire m_pkt_tail;
  output wire m_pkt_abort;

  // Tags from the get tracker
  input wire tag_avail;
  input wire [CW_TAG_W-1:0] tag_id;
  input wire [CW_GEN_W-1:0] tag_gen;
  output wire tag_take;
  output wire [CW_CTX_W-1:0] tag_ctx;
  output wire [CW_CMD_W-1:0] tag_cmd;
  output wire [CW_NODE_W-1:0] tag_node;
  output wire [CW_CTX_W-1:0] tag_peer_ctx;
  output wire [CW_ADDR_W-1:0] tag_addr;
  output wire [CW_LEN_W-1:0] tag_len;
  output wire [CW_WORD_W-1:0] tag_msg;
  output wire tag_irq;
  output wire [CW_NTF_EN_W-1:0] tag_ntf_en;
  output wire tag_sent_valid;
  output wire [CW_TAG_W-1:0] tag_sent_tag;

  // Errors found at the origin
  output wire err_valid;
  output wire [CW_ERR_W-1:0] err_code;
  output wire [CW_CTX_W-1:0] err_ctx;
  output wire [CW_NODE_W-1:0] err_node;
  output wire [CW_CMD_W-1:0] err_cmd;
  output wire [CW_ADDR_W-1:0] err_addr;

  // Source translation
  output wire m_lk_valid;
  input wire m_lk_ready;
  output wire [CW_PAGE_NUM_W-1:0] m_lk_page;
  output wire [CW_CTX_W-1:0] m_lk_ctx;
  output wire m_lk_read;
  output wire m_lk_write;
  input wire s_res_valid;
  output wire s_res_ready;
  input wire [CW_FRAME_W-1:0] s_res_frame;
  input wire s_res_fault;
  input wire s_res_epoch;
  output wire m_rel_valid;
  output wire m_rel_epoch;
  output wire tag_bypass;

  // Notification requests
  output wire m_ntf_valid;
  input wire m_ntf_ready;
  output wire [CW_CTX_W-1:0] m_ntf_ctx;
  output wire m_ntf_irq;
  output wire [CW_NE_W-1:0] m_ntf_entry;

  // Teardown
  input wire [CW_NUM_CTX-1:0] ctx_teardown;
  output wire td_marker_done;

  localparam integer KIND_W = 4;
  localparam integer FLAGS_W = 4;
  localparam integer BEAT_BYTES_W = $clog2(CW_STRB_W);
  localparam integer PAGE_BEAT_W = CW_PAGE_W - BEAT_BYTES_W;
  localparam integer CHUNK_BEAT_W = $clog2(CW_CHUNK_BEATS);
  localparam integer PAGE_CHUNK_W = PAGE_BEAT_W - CHUNK_BEAT_W;
  localparam integer SRC_BEAT_W = CW_ADDR_W - BEAT_BYTES_W;
  localparam integer SLOTS = CW_REQ_SLOTS;
  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer ROB_ADDR_W = SLOT_W + CHUNK_BEAT_W;

  // Decode to builder
  wire                    build_valid;
  wire                    build_ready;
  wire [      KIND_W-1:0] build_kind;
  wire [   CW_NODE_W-1:0] build_dst_node;
  wire [    CW_CTX_W-1:0] build_dst_ctx;
  wire [    CW_CTX_W-1:0] build_src_ctx;
  wire [    CW_INC_W-1:0] build_inc;
  wire [     FLAGS_W-1:0] build_flags;
  wire [ CW_NTF_EN_W-1:0] build_ntf_en;
  wire [    CW_CMD_W-1:0] build_cmd;
  wire [     CW_CD_W-1:0] build_data;
  wire                    build_lead;
  wire [BEAT_BYTES_W-1:0] build_rot;
  wire [ PAGE_BEAT_W-1:0] build_src_beats;
  wire [ PAGE_BEAT_W-1:0] build_dst_beats;
  wire [PAGE_CHUNK_W-1:0] build_bursts;
  wire [    CW_ERR_W-1:0] build_err_code;
  wire [   CW_ADDR_W-1:0] build_err_addr;
  wire                    build_xlat;

  // Decode to read engine
  wire                    fetch_valid;
  wire                    fetch_ready;
  wire [  SRC_BEAT_W-1:0] fetch_src_beat;
  wire [ PAGE_BEAT_W-1:0] fetch_end_beat;
  wire                    fetch_xlat;

  // Translation outcome to the sequencer
  wire                    xlat_valid;
  wire                    xlat_pop;
  wire                    xlat_fault;

  // Reorder slots
  wire                    slot_alloc;
  wire [      SLOT_W-1:0] slot_alloc_id;
  wire [CHUNK_BEAT_W-1:0] slot_alloc_beat;
  wire                    slot_full;
  wire                    slot_free;
  wire [      SLOT_W-1:0] slot_free_id;
  wire [       SLOTS-1:0] slot_landed;
  wire [       SLOTS-1:0] slot_failed;
  wire                    rob_rd_en;
  wire [  ROB_ADDR_W-1:0] rob_rd_addr;
  wire [   CW_BEAT_W-1:0] rob_rd_data;

  // Sequencer to output stage
  wire                    op_beat;
  wire                    op_read;
  wire                    op_second;
  wire                    op_tail;
  wire                    op_abort;
  wire [BEAT_BYTES_W-1:0] op_rot;
  wire                    head_push;
  wire                    head_first;
  wire                    head_tail;
  wire [   CW_FLIT_W-1:0] head_flit;
  wire                    flit_credit;
  wire                    pipe_empty;
  wire                    sent_empty;

  // Notification requests
  wire                    ntf_valid;
  wire                    ntf_ready;
  wire                    ntf_marker;
  wire                    ntf_wait;
  wire [    CW_CTX_W-1:0] ntf_ctx;
  wire                    ntf_irq;
  wire [CW_NE_BODY_W-1:0] ntf_entry;
  wire                    head_ntf;
  wire                    tail_ntf;

  // Output stage flit side bits
  localparam integer SIDE_W = 3;
  localparam integer SIDE_ABORT = 0;
  localparam integer SIDE_TAIL = 1;
  localparam integer SIDE_HEAD = 2;
  localparam [SIDE_W-1:0] FIRST_SIDE = 1 << SIDE_HEAD;

  // Output stage
  wire              pkt_valid;
  wire              pkt_tail;
  wire [SIDE_W-1:0] pkt_side;
  wire [SIDE_W-1:0] op_side;
  wire [SIDE_W-1:0] head_side;

  assign op_side[SIDE_ABORT]   = op_abort;
  assign op_side[SIDE_TAIL]    = op_tail;
  assign op_side[SIDE_HEAD]    = 1'b0;
  assign head_side[SIDE_ABORT] = 1'b0;
  assign head_side[SIDE_TAIL]  = head_tail;
  assign head_side[SIDE_HEAD]  = head_first;

  localparam integer SENT_DEPTH = 8;
  localparam integer SENT_COUNT_W = $clog2(SENT_DEPTH + 1);

  // Decoder
  cw_req_dec u_dec (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_priv         (ctx_priv),
      .ctx_incarnation  (ctx_incarnation),
      .ctx_teardown     (ctx_teardown),
      .s_cmd_valid      (s_cmd_valid),
      .s_cmd_ready      (s_cmd_ready),
      .s_cmd_data       (s_cmd_data),
      .m_build_valid    (build_valid),
      .m_build_ready    (build_ready),
      .m_build_kind     (build_kind),
      .m_build_dst_node (build_dst_node),
      .m_build_dst_ctx  (build_dst_ctx),
      .m_build_src_ctx  (build_src_ctx),
      .m_build_inc      (build_inc),
      .m_build_flags    (build_flags),
      .m_build_ntf_en   (build_ntf_en),
      .m_build_cmd      (build_cmd),
      .m_build_data     (build_data),
      .m_build_lead     (build_lead),
      .m_build_rot      (build_rot),
      .m_build_src_beats(build_src_beats),
      .m_build_dst_beats(build_dst_beats),
      .m_build_bursts   (build_bursts),
      .m_build_err_code (build_err_code),
      .m_build_err_addr (build_err_addr),
      .m_build_xlat     (build_xlat),
      .m_fetch_valid    (fetch_valid),
      .m_fetch_ready    (fetch_ready),
      .m_fetch_src_beat (fetch_src_beat),
      .m_fetch_end_beat (fetch_end_beat),
      .m_fetch_xlat     (fetch_xlat),
      .m_lk_valid       (m_lk_valid),
      .m_lk_ready       (m_lk_ready),
      .m_lk_page        (m_lk_page),
      .m_lk_ctx         (m_lk_ctx),
      .m_lk_read        (m_lk_read),
      .m_lk_write       (m_lk_write)
  );

  // Read engine
  cw_req_rd u_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_fetch_valid   (fetch_valid),
      .s_fetch_ready   (fetch_ready),
      .s_fetch_src_beat(fetch_src_beat),
      .s_fetch_end_beat(fetch_end_beat),
      .s_fetch_xlat    (fetch_xlat),
      .s_res_valid     (s_res_valid),
      .s_res_ready     (s_res_ready),
      .s_res_frame     (s_res_frame),
      .s_res_fault     (s_res_fault),
      .s_res_epoch     (s_res_epoch),
      .m_rel_valid     (m_rel_valid),
      .m_rel_epoch     (m_rel_epoch),
      .m_xlat_valid    (xlat_valid),
      .m_xlat_ready    (xlat_pop),
      .m_xlat_fault    (xlat_fault),
      .m_rd_valid      (m_rd_valid),
      .m_rd_ready      (m_rd_ready),
      .m_rd_addr       (m_rd_addr),
      .m_rd_len        (m_rd_len),
      .m_rd_tag        (m_rd_tag),
      .slot_alloc      (slot_alloc),
      .slot_alloc_id   (slot_alloc_id),
      .slot_alloc_beat (slot_alloc_beat),
      .slot_full       (slot_full),
      .rd_last_valid   (s_rd_valid && s_rd_last),
      .rd_last_slot    (s_rd_tag[SLOT_W-1:0])
  );

  // The upper read-tag bits are unused because tags carry only the slot.
  wire [CW_RD_TAG_W-SLOT_W-1:0] rd_tag_unused = s_rd_tag[CW_RD_TAG_W-1:SLOT_W];

  // Reorder buffer
  cw_req_rob u_rob (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_rd_valid     (s_rd_valid),
      .s_rd_data      (s_rd_data),
      .s_rd_resp      (s_rd_resp),
      .s_rd_last      (s_rd_last),
      .s_rd_slot      (s_rd_tag[SLOT_W-1:0]),
      .slot_alloc     (slot_alloc),
      .slot_alloc_id  (slot_alloc_id),
      .slot_alloc_beat(slot_alloc_beat),
      .slot_full      (slot_full),
      .slot_free      (slot_free),
      .slot_free_id   (slot_free_id),
      .rd_en          (rob_rd_en),
      .rd_addr        (rob_rd_addr),
      .rd_data        (rob_rd_data),
      .landed         (slot_landed),
      .failed         (slot_failed)
  );

  // Sequencer
  cw_req_seq u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .node_id          (node_id),
      .s_build_valid    (build_valid),
      .s_build_ready    (build_ready),
      .s_build_kind     (build_kind),
      .s_build_dst_node (build_dst_node),
      .s_build_dst_ctx  (build_dst_ctx),
      .s_build_src_ctx  (build_src_ctx),
      .s_build_inc      (build_inc),
      .s_build_flags    (build_flags),
      .s_build_ntf_en   (build_ntf_en),
      .s_build_cmd      (build_cmd),
      .s_build_data     (build_data),
      .s_build_lead     (build_lead),
      .s_build_rot      (build_rot),
      .s_build_src_beats(build_src_beats),
      .s_build_dst_beats(build_dst_beats),
      .s_build_bursts   (build_bursts),
      .s_build_err_code (build_err_code),
      .s_build_err_addr (build_err_addr),
      .s_build_xlat     (build_xlat),
      .xlat_valid       (xlat_valid),
      .xlat_pop         (xlat_pop),
      .xlat_fault       (xlat_fault),
      .landed           (slot_landed),
      .failed           (slot_failed),
      .slot_free        (slot_free),
      .slot_free_id     (slot_free_id),
      .rd_en            (rob_rd_en),
      .rd_addr          (rob_rd_addr),
      .op_beat          (op_beat),
      .op_read          (op_read),
      .op_second        (op_second),
      .op_tail          (op_tail),
      .op_abort         (op_abort),
      .op_rot           (op_rot),
      .head_push        (head_push),
      .head_first       (head_first),
      .head_tail        (head_tail),
      .head_flit        (head_flit),
      .flit_credit      (flit_credit),
      .pipe_empty       (pipe_empty),
      .sent_empty       (sent_empty),
      .ntf_valid        (ntf_valid),
      .ntf_ready        (ntf_ready),
      .ntf_marker       (ntf_marker),
      .ntf_wait         (ntf_wait),
      .ntf_ctx          (ntf_ctx),
      .ntf_irq          (ntf_irq),
      .ntf_entry        (ntf_entry),
      .head_ntf         (head_ntf),
      .tag_avail        (tag_avail),
      .tag_id           (tag_id),
      .tag_gen          (tag_gen),
      .tag_take         (tag_take),
      .tag_ctx          (tag_ctx),
      .tag_cmd          (tag_cmd),
      .tag_node         (tag_node),
      .tag_peer_ctx     (tag_peer_ctx),
      .tag_addr         (tag_addr),
      .tag_len          (tag_len),
      .tag_msg          (tag_msg),
      .tag_irq          (tag_irq),
      .tag_ntf_en       (tag_ntf_en),
      .tag_bypass       (tag_bypass),
      .err_valid        (err_valid),
      .err_code         (err_code),
      .err_ctx          (err_ctx),
      .err_node         (err_node),
      .err_cmd          (err_cmd),
      .err_addr         (err_addr),
      .ctx_teardown     (ctx_teardown)
  );

  // Rotation and output
  cw_flit_out #(
      .SIDE_W    (SIDE_W),
      .FIRST_SIDE(FIRST_SIDE)
  ) u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .op_valid      (op_beat),
      .op_read       (op_read),
      .op_second     (op_second),
      .op_rot        (op_rot),
      .op_side       (op_side),
      .op_insert     (1'b0),
      .op_insert_data({CW_BEAT_W{1'b0}}),
      .op_blank      (1'b0),
      .rd_data       (rob_rd_data),
      .s_flit_valid  (head_push),
      .s_flit_data   (head_flit),
      .s_flit_side   (head_side),
      .flit_credit   (flit_credit),
      .pipe_empty    (pipe_empty),
      .m_pkt_valid   (pkt_valid),
      .m_pkt_ready   (m_pkt_ready),
      .m_pkt_data    (m_pkt_data),
      .m_pkt_side    (pkt_side)
  );

  assign pkt_tail    = pkt_side[SIDE_TAIL];
  assign m_pkt_head  = pkt_side[SIDE_HEAD];
  assign m_pkt_abort = pkt_side[SIDE_ABORT];
  assign m_pkt_valid = pkt_valid;
  assign m_pkt_tail  = pkt_tail;

  // Tags of packets in flight
  // The FIFO cannot fill because at most one packet per flit of its queue, plus the one
  // being built, is in flight.
  wire                    sent_pop = pkt_valid && m_pkt_ready && pkt_tail;
  wire                    sent_ready_unused;
  wire                    sent_valid_unused;
  wire [SENT_COUNT_W-1:0] sent_count;

  cw_fifo #(
      .WIDTH(CW_TAG_W + 1),
      .DEPTH(SENT_DEPTH),
      .CNT_W(SENT_COUNT_W)
  ) u_sent_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(tag_take),
      .s_ready(sent_ready_unused),
      .s_data ({head_ntf, tag_id}),
      .m_valid(sent_valid_unused),
      .m_ready(sent_pop),
      .m_data ({tail_ntf, tag_sent_tag}),
      .count  (sent_count)
  );

  assign tag_sent_valid = sent_pop;
  assign sent_empty = (sent_count == {SENT_COUNT_W{1'b0}});

  // Notification requests in command order
  cw_req_ntf u_ntf (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (ntf_valid),
      .s_ready    (ntf_ready),
      .s_marker   (ntf_marker),
      .s_wait     (ntf_wait),
      .s_ctx      (ntf_ctx),
      .s_irq      (ntf_irq),
      .s_entry    (ntf_entry),
      .tail_done  (sent_pop && tail_ntf),
      .m_ntf_valid(m_ntf_valid),
      .m_ntf_ready(m_ntf_ready),
      .m_ntf_ctx  (m_ntf_ctx),
      .m_ntf_irq  (m_ntf_irq),
      .m_ntf_entry(m_ntf_entry),
      .marker_done(td_marker_done)
  );

endmodule
