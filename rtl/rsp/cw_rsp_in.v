// Responder request intake

module cw_rsp_in (
    clk,
    rst_n,
    global_enable,
    ctx_enable,
    ctx_teardown,
    ctx_priv,
    inb_epoch,
    s_req_valid,
    s_req_ready,
    s_req_data,
    s_req_head,
    s_req_tail,
    s_req_abort,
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
    accept,
    m_req_valid,
    m_req_ready,
    m_req_amo,
    m_req_mgmt,
    m_req_xlat,
    m_req_xepoch,
    m_req_inb,
    m_req_err,
    m_req_hdr,
    m_req_data,
    m_req_frame,
    rel_valid,
    rel_epoch
);

  `include "cw_rma_defs.vh"

  localparam integer LOOKUP_WRITE_BIT = 0;
  localparam integer LOOKUP_READ_BIT = 1;
  localparam integer LOOKUP_CTX_LSB = 2;
  localparam integer LOOKUP_PAGE_LSB = LOOKUP_CTX_LSB + CW_CTX_W;
  localparam integer LOOKUP_W = LOOKUP_PAGE_LSB + CW_PAGE_NUM_W;
  localparam integer REG_BYTES_W = $clog2(CW_REG_STRB_W);
  localparam integer WAIT_DATA_W = 2 * CW_WORD_W;
  localparam integer WAIT_W = CW_HDR_USED_W + WAIT_DATA_W + 2 * CW_ERR_W + 4;
  localparam integer WAIT_DEPTH = CW_RSP_WAIT_DEPTH;

  input wire clk;
  input wire rst_n;
  input wire global_enable;
  input wire [CW_NUM_CTX-1:0] ctx_enable;
  input wire [CW_NUM_CTX-1:0] ctx_teardown;
  input wire [CW_NUM_CTX-1:0] ctx_priv;
  input wire inb_epoch;

  // Request VC input
  input wire s_req_valid;
  output wire s_req_ready;
  input wire [CW_BEAT_W-1:0] s_req_data;
  input wire s_req_head;
  input wire s_req_tail;
  input wire s_req_abort;

  // Translation client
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

  // Accepted request, charged to the inbound epoch
  output wire accept;

  // Checked and translated requests
  // The frame is the untranslated page when no lookup was made.
  output wire m_req_valid;
  input wire m_req_ready;
  output wire m_req_amo;
  output wire m_req_mgmt;
  output wire m_req_xlat;
  output wire m_req_xepoch;
  output wire m_req_inb;
  output wire [CW_ERR_W-1:0] m_req_err;
  output wire [CW_BEAT_W-1:0] m_req_hdr;
  output wire [CW_BEAT_W-1:0] m_req_data;
  output wire [CW_FRAME_W-1:0] m_req_frame;

  // Failed request release
  output wire rel_valid;
  output wire rel_epoch;

  // Assemble requests
  reg                  pending_reg;
  reg  [CW_BEAT_W-1:0] pending_hdr_reg;
  reg                  check_valid_reg;
  wire                 check_go;

  assign s_req_ready = rst_n && (!check_valid_reg || check_go);

  // A request is its header beat and the next. A head or abort beat inside an open request
  // ends it as cut, and beats after the second of a longer packet are dropped.
  wire beat = s_req_valid && s_req_ready;
  wire emit = beat && pending_reg;
  wire emit_cut = s_req_head || s_req_abort;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
    end else if (beat) begin
      pending_reg <= s_req_head && !s_req_tail;
    end
  end

  always @(posedge clk) begin
    if (beat && s_req_head) begin
      pending_hdr_reg <= s_req_data;
    end
  end

  // Check in error priority order
  wire [CW_PKT_TYPE_W-1:0] check_type = pending_hdr_reg[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W];
  wire [CW_CTX_W-1:0] check_ctx = pending_hdr_reg[CW_HDR_DST_CTX_LSB+:CW_CTX_W];
  wire [CW_CMD_W-1:0] check_cmd = pending_hdr_reg[CW_HDR_CMD_LSB+:CW_CMD_W];
  wire [CW_LEN_W-1:0] check_len = pending_hdr_reg[CW_HDR_LEN_LSB+:CW_LEN_W];
  wire [CW_PAGE_W-1:0] check_src_low = pending_hdr_reg[CW_HDR_SRC_ADDR_LSB+:CW_PAGE_W];
  wire [CW_HAZ_WORD_LSB-1:0] check_dst_low = pending_hdr_reg[CW_HDR_DST_ADDR_LSB+:CW_HAZ_WORD_LSB];
  wire check_amo = (check_type == CW_PKT_AMO_REQ);
  wire check_mgmt = pending_hdr_reg[CW_HDR_MGMT_BIT];
  wire check_amo_cmd = (check_cmd == CW_CMD_FADD) || (check_cmd == CW_CMD_SWAP) ||
      (check_cmd == CW_CMD_CAS);
  wire check_ctx_off = !ctx_enable[check_ctx] || ctx_teardown[check_ctx];
  wire check_denied = check_mgmt && !(pending_hdr_reg[CW_HDR_PRIV_BIT] && ctx_priv[check_ctx]);
  wire check_unsupported = check_amo && (check_mgmt || !check_amo_cmd);

  // Check one-register management gets
  wire check_mgmt_shape = (check_len == CW_MGMT_LEN[CW_LEN_W-1:0]) &&
      (check_src_low[REG_BYTES_W-1:0] == {REG_BYTES_W{1'b0}});
  wire [CW_LEN_W:0] check_src_low_wide = {{(CW_LEN_W + 1 - CW_PAGE_W) {1'b0}}, check_src_low};
  wire [CW_LEN_W:0] check_src_end = check_src_low_wide + {1'b0, check_len};
  wire check_bad_length = !check_amo && ((check_len == {CW_LEN_W{1'b0}}) ||
      (check_len > CW_MAX_LEN[CW_LEN_W-1:0]) || (check_mgmt && !check_mgmt_shape));
  wire check_page_cross = !check_amo && (check_src_end > CW_MAX_LEN[CW_LEN_W:0]);
  wire check_word_off = (check_dst_low != {CW_HAZ_WORD_LSB{1'b0}});
  wire check_half_off = (check_dst_low[CW_HAZ_WORD_LSB-2:0] != {(CW_HAZ_WORD_LSB - 1) {1'b0}});
  wire check_bad_align = check_amo && ((check_cmd == CW_CMD_CAS) ? check_half_off : check_word_off);

  // Early and late failures
  reg [CW_ERR_W-1:0] check_early;
  reg [CW_ERR_W-1:0] check_late;

  always @(*) begin
    if (!global_enable) begin
      check_early = CW_ERR_NODE_DISABLED;
    end else if (check_ctx_off) begin
      check_early = CW_ERR_CTX_DISABLED;
    end else if (check_denied) begin
      check_early = CW_ERR_MGMT_DENIED;
    end else if (check_unsupported) begin
      check_early = CW_ERR_UNSUPPORTED;
    end else begin
      check_early = CW_ERR_NONE;
    end
  end

  always @(*) begin
    if (check_bad_length) begin
      check_late = CW_ERR_BAD_LENGTH;
    end else if (check_page_cross) begin
      check_late = CW_ERR_PAGE_CROSS;
    end else if (check_bad_align) begin
      check_late = CW_ERR_BAD_ALIGN;
    end else if (emit_cut) begin
      check_late = CW_ERR_READ;
    end else begin
      check_late = CW_ERR_NONE;
    end
  end

  // Decide the lookup
  wire check_lookup = (check_early == CW_ERR_NONE) && !pending_hdr_reg[CW_HDR_BYPASS_BIT] &&
      !check_mgmt;

  reg check_amo_reg;
  reg check_mgmt_reg;
  reg check_lookup_reg;
  reg check_inb_reg;
  reg [CW_ERR_W-1:0] check_early_reg;
  reg [CW_ERR_W-1:0] check_late_reg;
  reg [CW_HDR_USED_W-1:0] check_hdr_reg;
  reg [WAIT_DATA_W-1:0] check_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      check_valid_reg <= 1'b0;
    end else if (emit) begin
      check_valid_reg <= 1'b1;
    end else if (check_go) begin
      check_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      check_amo_reg    <= check_amo;
      check_mgmt_reg   <= check_mgmt;
      check_lookup_reg <= check_lookup;
      check_inb_reg    <= inb_epoch;
      check_early_reg  <= check_early;
      check_late_reg   <= check_late;
      check_hdr_reg    <= pending_hdr_reg[0+:CW_HDR_USED_W];
      check_data_reg   <= s_req_data[0+:WAIT_DATA_W];
    end
  end

  // Look up source or target
  wire [CW_PAGE_NUM_W-1:0] check_src_page =
      check_hdr_reg[CW_HDR_SRC_ADDR_LSB+CW_PAGE_W+:CW_PAGE_NUM_W];
  wire [CW_PAGE_NUM_W-1:0] check_dst_page =
      check_hdr_reg[CW_HDR_DST_ADDR_LSB+CW_PAGE_W+:CW_PAGE_NUM_W];
  wire [LOOKUP_W-1:0] lookup_in = {
    check_amo_reg ? check_dst_page : check_src_page,
    check_hdr_reg[CW_HDR_DST_CTX_LSB+:CW_CTX_W],
    1'b1,
    check_amo_reg
  };
  wire lookup_slot_ready;
  wire [LOOKUP_W-1:0] lookup_out;
  wire lookup_out_valid;
  wire wait_push_ready;
  wire check_move = check_valid_reg && wait_push_ready && (!check_lookup_reg || lookup_slot_ready);

  assign check_go = check_move;

  cw_skid #(
      .WIDTH(LOOKUP_W)
  ) u_lk_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(check_move && check_lookup_reg),
      .s_ready(lookup_slot_ready),
      .s_data (lookup_in),
      .m_valid(lookup_out_valid),
      .m_ready(m_lk_ready),
      .m_data (lookup_out)
  );

  assign m_lk_valid = lookup_out_valid && rst_n;
  assign m_lk_page  = lookup_out[LOOKUP_PAGE_LSB+:CW_PAGE_NUM_W];
  assign m_lk_ctx   = lookup_out[LOOKUP_CTX_LSB+:CW_CTX_W];
  assign m_lk_read  = lookup_out[LOOKUP_READ_BIT];
  assign m_lk_write = lookup_out[LOOKUP_WRITE_BIT];

  // Wait for results in order
  wire                            wait_valid;
  wire                            wait_pop;
  wire [              WAIT_W-1:0] wait_out;
  wire [$clog2(WAIT_DEPTH+1)-1:0] wait_count_unused;

  cw_fifo #(
      .WIDTH(WAIT_W),
      .DEPTH(WAIT_DEPTH)
  ) u_wait_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(check_move),
      .s_ready(wait_push_ready),
      .s_data({
        check_amo_reg,
        check_mgmt_reg,
        check_lookup_reg,
        check_inb_reg,
        check_early_reg,
        check_late_reg,
        check_data_reg,
        check_hdr_reg
      }),
      .m_valid(wait_valid),
      .m_ready(wait_pop),
      .m_data(wait_out),
      .count(wait_count_unused)
  );

  wire [CW_HDR_USED_W-1:0] wait_hdr = wait_out[0+:CW_HDR_USED_W];
  wire [  WAIT_DATA_W-1:0] wait_data = wait_out[CW_HDR_USED_W+:WAIT_DATA_W];
  wire [     CW_ERR_W-1:0] wait_late = wait_out[CW_HDR_USED_W+WAIT_DATA_W+:CW_ERR_W];
  wire [     CW_ERR_W-1:0] wait_early = wait_out[CW_HDR_USED_W+WAIT_DATA_W+CW_ERR_W+:CW_ERR_W];
  wire                     wait_inb = wait_out[WAIT_W-4];
  wire                     wait_lookup = wait_out[WAIT_W-3];
  wire                     wait_mgmt = wait_out[WAIT_W-2];
  wire                     wait_amo = wait_out[WAIT_W-1];

  // Take the head and result
  reg                      req_valid_reg;
  reg                      req_amo_reg;
  reg                      req_mgmt_reg;
  reg                      req_xlat_reg;
  reg                      req_xepoch_reg;
  reg                      req_inb_reg;
  reg  [     CW_ERR_W-1:0] req_err_reg;
  reg  [    CW_BEAT_W-1:0] req_hdr_reg;
  reg  [    CW_BEAT_W-1:0] req_data_reg;
  reg  [   CW_FRAME_W-1:0] req_frame_reg;
  wire                     req_open = !req_valid_reg || m_req_ready;

  assign wait_pop = wait_valid && req_open && (!wait_lookup || s_res_valid);
  assign s_res_ready = rst_n && wait_valid && wait_lookup && req_open;

  wire wait_fault = wait_lookup && s_res_fault;
  wire [CW_PAGE_NUM_W-1:0] wait_page = wait_amo ?
      wait_hdr[CW_HDR_DST_ADDR_LSB+CW_PAGE_W+:CW_PAGE_NUM_W] :
      wait_hdr[CW_HDR_SRC_ADDR_LSB+CW_PAGE_W+:CW_PAGE_NUM_W];
  reg [CW_ERR_W-1:0] wait_err;

  always @(*) begin
    if (wait_early != CW_ERR_NONE) begin
      wait_err = wait_early;
    end else if (wait_fault) begin
      wait_err = CW_ERR_XLAT_FAULT;
    end else begin
      wait_err = wait_late;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
    end else if (wait_pop) begin
      req_valid_reg <= 1'b1;
    end else if (m_req_ready) begin
      req_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (wait_pop) begin
      req_amo_reg    <= wait_amo;
      req_mgmt_reg   <= wait_mgmt;
      req_xlat_reg   <= wait_lookup && (wait_err == CW_ERR_NONE);
      req_xepoch_reg <= s_res_epoch;
      req_inb_reg    <= wait_inb;
      req_err_reg    <= wait_err;
      req_hdr_reg    <= {{(CW_BEAT_W - CW_HDR_USED_W) {1'b0}}, wait_hdr};
      req_data_reg   <= {{(CW_BEAT_W - WAIT_DATA_W) {1'b0}}, wait_data};
      req_frame_reg  <= wait_lookup ? s_res_frame : wait_page;
    end
  end

  assign m_req_valid  = req_valid_reg;
  assign m_req_amo    = req_amo_reg;
  assign m_req_mgmt   = req_mgmt_reg;
  assign m_req_xlat   = req_xlat_reg;
  assign m_req_xepoch = req_xepoch_reg;
  assign m_req_inb    = req_inb_reg;
  assign m_req_err    = req_err_reg;
  assign m_req_hdr    = req_hdr_reg;
  assign m_req_data   = req_data_reg;
  assign m_req_frame  = req_frame_reg;

  // Release failed translations at once
  assign rel_valid = wait_pop && wait_lookup && (wait_err != CW_ERR_NONE);
  assign rel_epoch = s_res_epoch;
  assign accept    = emit;

endmodule
