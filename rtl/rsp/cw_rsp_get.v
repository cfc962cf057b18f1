// Responder get streamer

module cw_rsp_get (
    clk,
    rst_n,
    node_id,
    s_get_valid,
    s_get_ready,
    s_get_hdr,
    s_get_frame,
    s_get_xlat,
    s_get_xepoch,
    s_get_inb,
    s_get_mgmt,
    m_rd_valid,
    m_rd_ready,
    m_rd_addr,
    m_rd_len,
    m_rd_slot,
    s_rd_valid,
    s_rd_data,
    s_rd_resp,
    s_rd_last,
    s_rd_slot,
    m_pkt_valid,
    m_pkt_ready,
    m_pkt_data,
    m_pkt_head,
    m_pkt_tail,
    m_pkt_end,
    m_rec_valid,
    m_rec_ready,
    m_rec_ntf,
    m_rec_ctx,
    m_rec_irq,
    m_rec_entry,
    m_rec_inb,
    rel_valid,
    rel_epoch,
    m_mr_valid,
    m_mr_ready,
    m_mr_addr,
    s_mr_valid,
    s_mr_data,
    s_mr_err
);

  `include "cw_rma_defs.vh"

  localparam integer BEAT_BYTES_W = $clog2(CW_STRB_W);
  localparam integer CHUNK_BYTES_W = $clog2(CW_CHUNK_BYTES);
  localparam integer CHUNK_BEAT_W = CHUNK_BYTES_W - BEAT_BYTES_W;
  localparam integer PAGE_BEAT_W = CW_PAGE_W - BEAT_BYTES_W;
  localparam integer PAGE_CHUNK_W = CW_PAGE_W - CHUNK_BYTES_W;
  localparam integer REQ_DEPTH = 2;

  // Get descriptor fields
  localparam integer DESC_SRC_ADDR_LSB = 0;
  localparam integer DESC_DST_ADDR_LSB = DESC_SRC_ADDR_LSB + CW_ADDR_W;
  localparam integer DESC_LEN_LSB = DESC_DST_ADDR_LSB + CW_ADDR_W;
  localparam integer DESC_TAG_LSB = DESC_LEN_LSB + CW_LEN_W;
  localparam integer DESC_GEN_LSB = DESC_TAG_LSB + CW_TAG_W;
  localparam integer DESC_CMD_LSB = DESC_GEN_LSB + CW_GEN_W;
  localparam integer DESC_NTF_EN_LSB = DESC_CMD_LSB + CW_CMD_W;
  localparam integer DESC_IRQ_BIT = DESC_NTF_EN_LSB + CW_NTF_EN_W;
  localparam integer DESC_INC_LSB = DESC_IRQ_BIT + 1;
  localparam integer DESC_SRC_CTX_LSB = DESC_INC_LSB + CW_INC_W;
  localparam integer DESC_DST_CTX_LSB = DESC_SRC_CTX_LSB + CW_CTX_W;
  localparam integer DESC_SRC_NODE_LSB = DESC_DST_CTX_LSB + CW_CTX_W;
  localparam integer DESC_FRAME_LSB = DESC_SRC_NODE_LSB + CW_NODE_W;
  localparam integer DESC_XLAT_BIT = DESC_FRAME_LSB + CW_FRAME_W;
  localparam integer DESC_XEPOCH_BIT = DESC_XLAT_BIT + 1;
  localparam integer DESC_INB_BIT = DESC_XEPOCH_BIT + 1;
  localparam integer DESC_MGMT_BIT = DESC_INB_BIT + 1;
  localparam integer DESC_W = DESC_MGMT_BIT + 1;
  localparam integer REG_BYTES_W = $clog2(CW_REG_STRB_W);
  localparam integer WORD_SEL_W = BEAT_BYTES_W - REG_BYTES_W;
  localparam integer REG_WORDS = CW_BEAT_W / CW_REG_DATA_W;

  input wire clk;
  input wire rst_n;
  input wire [CW_NODE_W-1:0] node_id;

  // Checked get requests
  input wire s_get_valid;
  output wire s_get_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Type, management, bypass and the reserved bits are not used here.
  input wire [CW_BEAT_W-1:0] s_get_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CW_FRAME_W-1:0] s_get_frame;
  input wire s_get_xlat;
  input wire s_get_xepoch;
  input wire s_get_inb;
  input wire s_get_mgmt;

  // Source reads (tagged by slot)
  output wire m_rd_valid;
  input wire m_rd_ready;
  output wire [CW_ADDR_W-1:0] m_rd_addr;
  output wire [CW_AXI_LEN_W-1:0] m_rd_len;
  output wire [CW_LAND_SLOT_W-1:0] m_rd_slot;
  input wire s_rd_valid;
  input wire [CW_BEAT_W-1:0] s_rd_data;
  input wire [CW_AXI_RESP_W-1:0] s_rd_resp;
  input wire s_rd_last;
  input wire [CW_LAND_SLOT_W-1:0] s_rd_slot;

  // Response packets, whole flits
  output wire m_pkt_valid;
  input wire m_pkt_ready;
  output wire [CW_BEAT_W-1:0] m_pkt_data;
  output wire m_pkt_head;
  output wire m_pkt_tail;
  output wire m_pkt_end;

  // Operation records
  output wire m_rec_valid;
  input wire m_rec_ready;
  output wire m_rec_ntf;
  output wire [CW_CTX_W-1:0] m_rec_ctx;
  output wire m_rec_irq;
  output wire [CW_NE_W-1:0] m_rec_entry;
  output wire m_rec_inb;

  // Translation release
  output wire rel_valid;
  output wire rel_epoch;

  // Register reads of management gets
  output wire m_mr_valid;
  input wire m_mr_ready;
  output wire [CW_REG_ADDR_W-1:0] m_mr_addr;
  input wire s_mr_valid;
  input wire [CW_REG_DATA_W-1:0] s_mr_data;
  input wire s_mr_err;

  // Slot events
  wire slot_alloc;
  wire [CW_LAND_SLOT_W-1:0] slot_alloc_id;
  wire [CHUNK_BEAT_W-1:0] slot_alloc_beat;
  wire slot_free;
  wire [CW_LAND_SLOT_W-1:0] slot_free_id;

  // Queue requests
  wire [DESC_W-1:0] desc_in;
  wire req_valid;
  wire req_pop;
  wire [DESC_W-1:0] req_desc;
  wire [$clog2(REQ_DEPTH+1)-1:0] req_count_unused;

  assign desc_in[DESC_SRC_ADDR_LSB+:CW_ADDR_W] = s_get_hdr[CW_HDR_SRC_ADDR_LSB+:CW_ADDR_W];
  assign desc_in[DESC_DST_ADDR_LSB+:CW_ADDR_W] = s_get_hdr[CW_HDR_DST_ADDR_LSB+:CW_ADDR_W];
  assign desc_in[DESC_LEN_LSB+:CW_LEN_W] = s_get_hdr[CW_HDR_LEN_LSB+:CW_LEN_W];
  assign desc_in[DESC_TAG_LSB+:CW_TAG_W] = s_get_hdr[CW_HDR_TAG_LSB+:CW_TAG_W];
  assign desc_in[DESC_GEN_LSB+:CW_GEN_W] = s_get_hdr[CW_HDR_GEN_LSB+:CW_GEN_W];
  assign desc_in[DESC_CMD_LSB+:CW_CMD_W] = s_get_hdr[CW_HDR_CMD_LSB+:CW_CMD_W];
  assign desc_in[DESC_NTF_EN_LSB+:CW_NTF_EN_W] = s_get_hdr[CW_HDR_NTF_EN_LSB+:CW_NTF_EN_W];
  assign desc_in[DESC_IRQ_BIT] = s_get_hdr[CW_HDR_IRQ_BIT];
  assign desc_in[DESC_INC_LSB+:CW_INC_W] = s_get_hdr[CW_HDR_INC_LSB+:CW_INC_W];
  assign desc_in[DESC_SRC_CTX_LSB+:CW_CTX_W] = s_get_hdr[CW_HDR_SRC_CTX_LSB+:CW_CTX_W];
  assign desc_in[DESC_DST_CTX_LSB+:CW_CTX_W] = s_get_hdr[CW_HDR_DST_CTX_LSB+:CW_CTX_W];
  assign desc_in[DESC_SRC_NODE_LSB+:CW_NODE_W] = s_get_hdr[CW_HDR_SRC_NODE_LSB+:CW_NODE_W];
  assign desc_in[DESC_FRAME_LSB+:CW_FRAME_W] = s_get_frame;
  assign desc_in[DESC_XLAT_BIT] = s_get_xlat;
  assign desc_in[DESC_XEPOCH_BIT] = s_get_xepoch;
  assign desc_in[DESC_INB_BIT] = s_get_inb;
  assign desc_in[DESC_MGMT_BIT] = s_get_mgmt;

  cw_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_get_valid),
      .s_ready(s_get_ready),
      .s_data (desc_in),
      .m_valid(req_valid),
      .m_ready(req_pop),
      .m_data (req_desc),
      .count  (req_count_unused)
  );

  // Gets for the builder
  wire desc_push_ready;
  wire desc_valid;
  wire desc_pop;
  wire [DESC_W-1:0] desc;
  wire [$clog2(CW_LAND_SLOTS+1)-1:0] desc_count_unused;

  cw_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(CW_LAND_SLOTS)
  ) u_desc_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(req_pop),
      .s_ready(desc_push_ready),
      .s_data (req_desc),
      .m_valid(desc_valid),
      .m_ready(desc_pop),
      .m_data (desc),
      .count  (desc_count_unused)
  );

  // Read engine

  reg                       rd_busy_reg;
  reg                       rd_mgmt_reg;
  reg  [    WORD_SEL_W-1:0] rd_word_reg;
  reg  [ CW_PAGE_NUM_W-1:0] rd_page_reg;
  reg  [  PAGE_CHUNK_W-1:0] rd_chunk_reg;
  reg  [  CHUNK_BEAT_W-1:0] rd_beat_reg;
  reg  [   PAGE_BEAT_W-1:0] rd_end_reg;
  reg                       ar_valid_reg;
  reg  [     CW_ADDR_W-1:0] ar_addr_reg;
  reg  [  CHUNK_BEAT_W-1:0] ar_len_reg;
  reg  [CW_LAND_SLOT_W-1:0] ar_slot_reg;
  reg                       ar_mgmt_reg;
  reg  [    WORD_SEL_W-1:0] ar_word_reg;
  reg                       mr_busy_reg;

  // Find the last source beat
  wire [     CW_PAGE_W-1:0] req_src = req_desc[DESC_SRC_ADDR_LSB+:CW_PAGE_W];
  wire [     CW_PAGE_W-1:0] req_len_low = req_desc[DESC_LEN_LSB+:CW_PAGE_W];
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the page beat of the last byte is kept. A 4 KB get starts at the page base, so its
  // length wraps to zero here and still ends at the page end.
  wire [     CW_PAGE_W-1:0] req_end_byte = req_src[CW_PAGE_W-1:0] + req_len_low - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign req_pop = req_valid && !rd_busy_reg && desc_push_ready;

  // Cut gets into aligned bursts
  wire last_burst = (rd_chunk_reg == rd_end_reg[PAGE_BEAT_W-1:CHUNK_BEAT_W]);
  wire [CHUNK_BEAT_W-1:0] burst_end =
      last_burst ? rd_end_reg[CHUNK_BEAT_W-1:0] : {CHUNK_BEAT_W{1'b1}};
  wire slots_full;

  // A management get reads one register in place of its burst. Only one register read is
  // outstanding, and a second one waits in the AR register.
  wire mr_open = !mr_busy_reg;
  wire ar_ready = ar_mgmt_reg ? (m_mr_ready && mr_open) : m_rd_ready;
  wire issue = rd_busy_reg && !slots_full && (!ar_valid_reg || ar_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_busy_reg  <= 1'b0;
      ar_valid_reg <= 1'b0;
    end else begin
      if (req_pop) begin
        rd_busy_reg <= 1'b1;
      end else if (issue && last_burst) begin
        rd_busy_reg <= 1'b0;
      end
      if (issue) begin
        ar_valid_reg <= 1'b1;
      end else if (ar_ready) begin
        ar_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (req_pop) begin
      rd_mgmt_reg  <= req_desc[DESC_MGMT_BIT];
      rd_word_reg  <= req_src[BEAT_BYTES_W-1:REG_BYTES_W];
      rd_page_reg  <= req_desc[DESC_FRAME_LSB+:CW_FRAME_W];
      rd_chunk_reg <= req_src[CW_PAGE_W-1:CHUNK_BYTES_W];
      rd_beat_reg  <= req_src[CHUNK_BYTES_W-1:BEAT_BYTES_W];
      rd_end_reg   <= req_end_byte[CW_PAGE_W-1:BEAT_BYTES_W];
    end else if (issue) begin
      rd_chunk_reg <= rd_chunk_reg + 1'b1;
      rd_beat_reg  <= {CHUNK_BEAT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      ar_addr_reg <= {rd_page_reg, rd_chunk_reg, rd_beat_reg, {BEAT_BYTES_W{1'b0}}};
      ar_len_reg  <= burst_end - rd_beat_reg;
      ar_slot_reg <= slot_alloc_id;
      ar_mgmt_reg <= rd_mgmt_reg;
      ar_word_reg <= rd_word_reg;
    end
  end

  assign slot_alloc = issue;
  assign slot_alloc_beat = rd_beat_reg;

  assign m_rd_valid = ar_valid_reg && !ar_mgmt_reg;
  assign m_rd_addr = ar_addr_reg;
  assign m_rd_len = {{(CW_AXI_LEN_W - CHUNK_BEAT_W) {1'b0}}, ar_len_reg};
  assign m_rd_slot = ar_slot_reg;

  assign m_mr_valid = ar_valid_reg && ar_mgmt_reg && mr_open && rst_n;
  assign m_mr_addr = {ar_addr_reg[CW_REG_ADDR_W-1:BEAT_BYTES_W], ar_word_reg, {REG_BYTES_W{1'b0}}};

  // Hold the register answer
  reg mr_hold_reg;
  reg [CW_LAND_SLOT_W-1:0] mr_slot_reg;
  reg [CW_REG_DATA_W-1:0] mr_data_reg;
  reg mr_err_reg;
  wire mr_land = mr_hold_reg && !s_rd_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      mr_busy_reg <= 1'b0;
      mr_hold_reg <= 1'b0;
    end else begin
      if (m_mr_valid && m_mr_ready) begin
        mr_busy_reg <= 1'b1;
      end else if (mr_land) begin
        mr_busy_reg <= 1'b0;
      end
      if (s_mr_valid) begin
        mr_hold_reg <= 1'b1;
      end else if (mr_land) begin
        mr_hold_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (m_mr_valid && m_mr_ready) begin
      mr_slot_reg <= ar_slot_reg;
    end
    if (s_mr_valid) begin
      mr_data_reg <= s_mr_data;
      mr_err_reg  <= s_mr_err;
    end
  end

  // Merge register answers into landing writes
  // The word is repeated across the beat to place it under the source offset whatever it is.
  wire land_valid = s_rd_valid || mr_land;
  wire [CW_LAND_SLOT_W-1:0] land_slot = s_rd_valid ? s_rd_slot : mr_slot_reg;
  wire [CW_BEAT_W-1:0] land_data = s_rd_valid ? s_rd_data : {REG_WORDS{mr_data_reg}};
  wire land_last = s_rd_valid ? s_rd_last : 1'b1;
  wire land_error = s_rd_valid ? (s_rd_resp != CW_AXI_RESP_OKAY) : mr_err_reg;

  // Landing buffer
  wire [CW_LAND_SLOTS-1:0] busy;
  wire [CW_LAND_SLOTS-1:0] landed;
  wire [CW_LAND_SLOTS-1:0] failed;
  wire [CW_LAND_SLOTS*CHUNK_BEAT_W-1:0] fill;
  wire [CHUNK_BEAT_W-1:0] land_beat;

  cw_slot_flags #(
      .SLOTS     (CW_LAND_SLOTS),
      .FILL_W    (CHUNK_BEAT_W),
      .TRACK_BUSY(1)
  ) u_slots (
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc     (slot_alloc),
      .alloc_beat(slot_alloc_beat),
      .alloc_id  (slot_alloc_id),
      .full      (slots_full),
      .free      (slot_free),
      .free_id   (slot_free_id),
      .land_valid(land_valid),
      .land_slot (land_slot),
      .land_last (land_last),
      .land_error(land_error),
      .land_beat (land_beat),
      .fill      (fill),
      .busy      (busy),
      .landed    (landed),
      .failed    (failed)
  );

  // Land returning beats
  wire land_rd_en;
  wire [CW_LAND_SLOT_W+CHUNK_BEAT_W-1:0] land_rd_addr;
  wire [CW_BEAT_W-1:0] land_rd_data;

  cw_ram_1r1w #(
      .DEPTH(CW_LAND_SLOTS * CW_CHUNK_BEATS),
      .WIDTH(CW_BEAT_W)
  ) u_land_ram (
      .clk    (clk),
      .wr_en  (land_valid),
      .wr_addr({land_slot, land_beat}),
      .wr_data(land_data),
      .rd_en  (land_rd_en),
      .rd_addr(land_rd_addr),
      .rd_data(land_rd_data)
  );

  // Packet builder

  cw_rsp_get_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .node_id      (node_id),
      .desc_valid   (desc_valid),
      .desc_pop     (desc_pop),
      .desc_src     (desc[DESC_SRC_ADDR_LSB+:CW_ADDR_W]),
      .desc_dst     (desc[DESC_DST_ADDR_LSB+:CW_ADDR_W]),
      .desc_len     (desc[DESC_LEN_LSB+:CW_LEN_W]),
      .desc_tag     (desc[DESC_TAG_LSB+:CW_TAG_W]),
      .desc_gen     (desc[DESC_GEN_LSB+:CW_GEN_W]),
      .desc_cmd     (desc[DESC_CMD_LSB+:CW_CMD_W]),
      .desc_ntf_en  (desc[DESC_NTF_EN_LSB+:CW_NTF_EN_W]),
      .desc_irq     (desc[DESC_IRQ_BIT]),
      .desc_inc     (desc[DESC_INC_LSB+:CW_INC_W]),
      .desc_src_ctx (desc[DESC_SRC_CTX_LSB+:CW_CTX_W]),
      .desc_dst_ctx (desc[DESC_DST_CTX_LSB+:CW_CTX_W]),
      .desc_src_node(desc[DESC_SRC_NODE_LSB+:CW_NODE_W]),
      .desc_xlat    (desc[DESC_XLAT_BIT]),
      .desc_xepoch  (desc[DESC_XEPOCH_BIT]),
      .desc_inb     (desc[DESC_INB_BIT]),
      .busy         (busy),
      .fill         (fill),
      .landed       (landed),
      .failed       (failed),
      .slot_free    (slot_free),
      .slot_free_id (slot_free_id),
      .land_rd_en   (land_rd_en),
      .land_rd_addr (land_rd_addr),
      .land_rd_data (land_rd_data),
      .m_pkt_valid  (m_pkt_valid),
      .m_pkt_ready  (m_pkt_ready),
      .m_pkt_data   (m_pkt_data),
      .m_pkt_head   (m_pkt_head),
      .m_pkt_tail   (m_pkt_tail),
      .m_pkt_end    (m_pkt_end),
      .m_rec_valid  (m_rec_valid),
      .m_rec_ready  (m_rec_ready),
      .m_rec_ntf    (m_rec_ntf),
      .m_rec_ctx    (m_rec_ctx),
      .m_rec_irq    (m_rec_irq),
      .m_rec_entry  (m_rec_entry),
      .m_rec_inb    (m_rec_inb),
      .rel_valid    (rel_valid),
      .rel_epoch    (rel_epoch)
  );

endmodule
