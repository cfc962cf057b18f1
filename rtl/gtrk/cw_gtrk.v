// Get tracker

module cw_gtrk (
    clk,
    rst_n,
    timeout,
    alloc_avail,
    alloc_tag,
    alloc_gen,
    alloc_take,
    alloc_ctx,
    alloc_cmd,
    alloc_node,
    alloc_peer_ctx,
    alloc_addr,
    alloc_len,
    alloc_msg,
    alloc_irq,
    alloc_ntf_en,
    alloc_bypass,
    sent_valid,
    sent_tag,
    clm_valid,
    clm_kind,
    clm_tag,
    clm_gen,
    clm_err,
    clm_value,
    clm_ofs,
    clm_res_valid,
    clm_res_ok,
    clm_res_addr,
    clm_res_ctx,
    clm_res_bypass,
    wdone_valid,
    wdone_tag,
    wdone_gen,
    wdone_bytes,
    wdone_err,
    ntf_valid,
    ntf_ready,
    ntf_ctx,
    ntf_irq,
    ntf_entry,
    err_valid,
    err_code,
    err_ctx,
    err_node,
    err_cmd,
    err_addr,
    tag_busy,
    ctx_teardown,
    td_ctx,
    td_tags_clear
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [CW_TMO_W-1:0] timeout;

  // Tag allocation by the requester
  output wire alloc_avail;
  output wire [CW_TAG_W-1:0] alloc_tag;
  output wire [CW_GEN_W-1:0] alloc_gen;
  input wire alloc_take;
  input wire [CW_CTX_W-1:0] alloc_ctx;
  input wire [CW_CMD_W-1:0] alloc_cmd;
  input wire [CW_NODE_W-1:0] alloc_node;
  input wire [CW_CTX_W-1:0] alloc_peer_ctx;
  input wire [CW_ADDR_W-1:0] alloc_addr;
  input wire [CW_LEN_W-1:0] alloc_len;
  input wire [CW_WORD_W-1:0] alloc_msg;
  input wire alloc_irq;
  input wire [CW_NTF_EN_W-1:0] alloc_ntf_en;
  input wire alloc_bypass;
  input wire sent_valid;
  input wire [CW_TAG_W-1:0] sent_tag;

  // Response lane claims
  input wire clm_valid;
  input wire [CW_CLM_KIND_W-1:0] clm_kind;
  input wire [CW_TAG_W-1:0] clm_tag;
  input wire [CW_GEN_W-1:0] clm_gen;
  input wire [CW_ERR_W-1:0] clm_err;
  input wire [CW_WORD_W-1:0] clm_value;
  input wire [CW_OFS_W-1:0] clm_ofs;
  output wire clm_res_valid;
  output wire clm_res_ok;
  output wire [CW_ADDR_W-1:0] clm_res_addr;
  output wire [CW_CTX_W-1:0] clm_res_ctx;
  output wire clm_res_bypass;

  // Reserved writes ended
  input wire wdone_valid;
  input wire [CW_TAG_W-1:0] wdone_tag;
  input wire [CW_GEN_W-1:0] wdone_gen;
  input wire [CW_LEN_W-1:0] wdone_bytes;
  input wire [CW_ERR_W-1:0] wdone_err;

  // Notification requests
  output wire ntf_valid;
  input wire ntf_ready;
  output wire [CW_CTX_W-1:0] ntf_ctx;
  output wire ntf_irq;
  output wire [CW_NE_W-1:0] ntf_entry;

  // Failures found at this node
  output wire err_valid;
  output wire [CW_ERR_W-1:0] err_code;
  output wire [CW_CTX_W-1:0] err_ctx;
  output wire [CW_NODE_W-1:0] err_node;
  output wire [CW_CMD_W-1:0] err_cmd;
  output wire [CW_ADDR_W-1:0] err_addr;

  output wire [CW_NUM_TAGS-1:0] tag_busy;

  // Teardown
  input wire [CW_NUM_CTX-1:0] ctx_teardown;
  input wire [CW_CTX_W-1:0] td_ctx;
  output wire td_tags_clear;

  // A get has at most 17 chunks. Five bits let a faulty lane be refused rather than wrap.
  localparam integer RESV_W = 5;
  localparam [RESV_W-1:0] RESV_MAX = {RESV_W{1'b1}};

  // A send keeps its message word in the address field, which it does not use, and in a
  // short field above, so the descriptor still fits two macro columns.
  localparam integer MSG_HIGH_W = CW_WORD_W - CW_ADDR_W;

  // Descriptor layout
  localparam integer DESC_CTX_LSB = 0;
  localparam integer DESC_CMD_LSB = DESC_CTX_LSB + CW_CTX_W;
  localparam integer DESC_NODE_LSB = DESC_CMD_LSB + CW_CMD_W;
  localparam integer DESC_PEER_LSB = DESC_NODE_LSB + CW_NODE_W;
  localparam integer DESC_ADDR_LSB = DESC_PEER_LSB + CW_CTX_W;
  localparam integer DESC_LEN_LSB = DESC_ADDR_LSB + CW_ADDR_W;
  localparam integer DESC_IRQ_BIT = DESC_LEN_LSB + CW_LEN_W;
  localparam integer DESC_NTF_EN_LSB = DESC_IRQ_BIT + 1;
  localparam integer DESC_BYPASS_BIT = DESC_NTF_EN_LSB + CW_NTF_EN_W;
  localparam integer DESC_MSG_HIGH_LSB = DESC_BYPASS_BIT + 1;
  localparam integer DESC_W = DESC_MSG_HIGH_LSB + MSG_HIGH_W;

  localparam integer ADDR_HIGH_W = CW_ADDR_W - CW_OFS_W;

  // Tag indexes
  // A build that holds fewer tags than the tag field can number refuses a
  // claim or write end whose tag is out of its range.
  wire [CW_TAG_INDEX_W-1:0] sent_index = sent_tag[CW_TAG_INDEX_W-1:0];
  wire [CW_TAG_INDEX_W-1:0] clm_index = clm_tag[CW_TAG_INDEX_W-1:0];
  wire [CW_TAG_INDEX_W-1:0] wdone_index = wdone_tag[CW_TAG_INDEX_W-1:0];
  wire claim_held;
  wire wdone_held;

  // Per-tag state
  reg [CW_NUM_TAGS-1:0] busy_reg;
  reg [CW_NUM_TAGS-1:0] sent_reg;
  reg [CW_NUM_TAGS-1:0] get_reg;
  reg [CW_NUM_TAGS-1:0] amo_reg;
  reg [CW_NUM_TAGS-1:0] failed_reg;
  reg [CW_NUM_TAGS-1:0] local_reg;
  reg [CW_NUM_TAGS-1:0] done_reg;
  reg [CW_NUM_TAGS-1:0] ending_reg;
  reg [CW_GEN_W-1:0] gen_reg[0:CW_NUM_TAGS-1];
  reg [CW_ERR_W-1:0] err_reg[0:CW_NUM_TAGS-1];
  reg [RESV_W-1:0] resv_reg[0:CW_NUM_TAGS-1];
  reg [CW_LEN_W-1:0] left_reg[0:CW_NUM_TAGS-1];
  reg [CW_CTX_W-1:0] ctx_reg[0:CW_NUM_TAGS-1];
  reg [CW_NUM_TAGS-1:0] abort_match_reg;

  // Offer a free tag
  wire pool_avail;
  wire [CW_TAG_INDEX_W-1:0] pool_tag;
  wire [CW_GEN_W-1:0] pool_gen;
  wire alloc_fire = alloc_take && pool_avail;
  wire alloc_get = (alloc_cmd == CW_CMD_GET);
  wire alloc_amo = (alloc_cmd == CW_CMD_FADD) || (alloc_cmd == CW_CMD_SWAP) ||
      (alloc_cmd == CW_CMD_CAS);
  wire alloc_send = (alloc_cmd == CW_CMD_SEND);

  wire free_valid;
  wire [CW_TAG_INDEX_W-1:0] free_tag;
  wire [CW_TAG_INDEX_W-1:0] pool_next_tag;

  cw_gtrk_pool u_pool (
      .clk     (clk),
      .rst_n   (rst_n),
      .busy    (busy_reg),
      .next_tag(pool_next_tag),
      .next_gen(gen_reg[pool_next_tag]),
      .take    (alloc_fire),
      .avail   (pool_avail),
      .tag     (pool_tag),
      .gen     (pool_gen)
  );

  assign alloc_avail = pool_avail;
  assign alloc_gen   = pool_gen;

  // Widen tags to the field
  generate
    if (CW_TAG_INDEX_W < CW_TAG_W) begin : g_few_tags
      localparam integer HIGH_W = CW_TAG_W - CW_TAG_INDEX_W;
      reg clm_held_reg;

      always @(posedge clk) begin
        if (clm_valid) begin
          clm_held_reg <= (clm_tag[CW_TAG_W-1:CW_TAG_INDEX_W] == {HIGH_W{1'b0}});
        end
      end

      assign alloc_tag  = {{HIGH_W{1'b0}}, pool_tag};
      assign claim_held = clm_held_reg;
      assign wdone_held = (wdone_tag[CW_TAG_W-1:CW_TAG_INDEX_W] == {HIGH_W{1'b0}});

      // The requester only reports tags it was given
      wire unused_sent_high = ^sent_tag[CW_TAG_W-1:CW_TAG_INDEX_W];
    end else begin : g_all_tags
      assign alloc_tag  = pool_tag;
      assign claim_held = 1'b1;
      assign wdone_held = 1'b1;
    end
  endgenerate

  // Descriptor RAM
  // Claims read it first, and the end stage reads it in other cycles.
  wire ntf_rd_en;
  wire [CW_TAG_INDEX_W-1:0] ntf_rd_tag;
  wire [DESC_W-1:0] desc_wr_data;
  wire [DESC_W-1:0] desc;

  assign desc_wr_data[DESC_CTX_LSB+:CW_CTX_W] = alloc_ctx;
  assign desc_wr_data[DESC_CMD_LSB+:CW_CMD_W] = alloc_cmd;
  assign desc_wr_data[DESC_NODE_LSB+:CW_NODE_W] = alloc_node;
  assign desc_wr_data[DESC_PEER_LSB+:CW_CTX_W] = alloc_peer_ctx;
  assign desc_wr_data[DESC_ADDR_LSB+:CW_ADDR_W] = alloc_send ? alloc_msg[0+:CW_ADDR_W] : alloc_addr;
  assign desc_wr_data[DESC_LEN_LSB+:CW_LEN_W] = alloc_len;
  assign desc_wr_data[DESC_IRQ_BIT] = alloc_irq;
  assign desc_wr_data[DESC_NTF_EN_LSB+:CW_NTF_EN_W] = alloc_ntf_en;
  assign desc_wr_data[DESC_BYPASS_BIT] = alloc_bypass;
  assign desc_wr_data[DESC_MSG_HIGH_LSB+:MSG_HIGH_W] = alloc_msg[CW_ADDR_W+:MSG_HIGH_W];

  cw_ram_1r1w #(
      .DEPTH(CW_NUM_TAGS),
      .WIDTH(DESC_W)
  ) u_desc (
      .clk    (clk),
      .wr_en  (alloc_fire),
      .wr_addr(pool_tag),
      .wr_data(desc_wr_data),
      .rd_en  (clm_valid || ntf_rd_en),
      .rd_addr(clm_valid ? clm_index : ntf_rd_tag),
      .rd_data(desc)
  );

  wire [CW_CTX_W-1:0] desc_ctx = desc[DESC_CTX_LSB+:CW_CTX_W];
  wire [CW_ADDR_W-1:0] desc_addr = desc[DESC_ADDR_LSB+:CW_ADDR_W];

  // Register the claim
  reg claim_valid_reg;
  reg claim_fresh_reg;
  reg [CW_CLM_KIND_W-1:0] claim_kind_reg;
  reg [CW_TAG_INDEX_W-1:0] claim_tag_reg;
  reg [CW_GEN_W-1:0] claim_gen_reg;
  reg [CW_ERR_W-1:0] claim_err_reg;
  reg [CW_WORD_W-1:0] claim_value_reg;
  reg [CW_OFS_W-1:0] claim_ofs_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      claim_valid_reg <= 1'b0;
    end else begin
      claim_valid_reg <= clm_valid;
    end
  end

  // A reply cannot belong to a tag handed out in its own cycle, whose descriptor read would
  // return the previous owner's words.
  always @(posedge clk) begin
    if (clm_valid) begin
      claim_fresh_reg <= alloc_fire && (pool_tag == clm_index);
      claim_kind_reg  <= clm_kind;
      claim_tag_reg   <= clm_index;
      claim_gen_reg   <= clm_gen;
      claim_err_reg   <= clm_err;
      claim_value_reg <= clm_value;
      claim_ofs_reg   <= clm_ofs;
    end
  end

  // Look up the teardown flag
  reg abort_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      abort_valid_reg <= 1'b0;
    end else begin
      abort_valid_reg <= ctx_teardown[td_ctx];
    end
  end

  // Scan for timeouts
  wire [CW_NUM_TAGS-1:0] counting = busy_reg & sent_reg & ~failed_reg & ~done_reg & ~ending_reg;
  wire scan_valid;
  wire [CW_TAG_INDEX_W-1:0] scan_tag;

  cw_gtrk_scan u_scan (
      .clk       (clk),
      .rst_n     (rst_n),
      .timeout   (timeout),
      .alloc_fire(alloc_fire),
      .alloc_tag (pool_tag),
      .sent_valid(sent_valid),
      .sent_tag  (sent_index),
      .counting  (counting),
      .tmo_valid (scan_valid),
      .tmo_tag   (scan_tag)
  );

  wire tmo_hit = scan_valid && counting[scan_tag];

  // Release and count at completion
  wire [RESV_W-1:0] wdone_resv = resv_reg[wdone_index];
  wire wdone_ok = wdone_valid && wdone_held && busy_reg[wdone_index] &&
      (gen_reg[wdone_index] == wdone_gen) && (wdone_resv != {RESV_W{1'b0}});
  wire wdone_fail = wdone_ok && (wdone_err != CW_ERR_NONE);
  wire wdone_count = wdone_ok && (wdone_err == CW_ERR_NONE) && !failed_reg[wdone_index];
  wire [CW_LEN_W-1:0] wdone_left = left_reg[wdone_index];
  wire [CW_LEN_W:0] wdone_diff = {1'b0, wdone_left} - {1'b0, wdone_bytes};
  wire [CW_LEN_W-1:0] wdone_left_next = wdone_diff[CW_LEN_W] ? {CW_LEN_W{1'b0}} :
      wdone_diff[CW_LEN_W-1:0];
  wire wdone_all = wdone_count && (wdone_left_next == {CW_LEN_W{1'b0}});
  wire wdone_ends = wdone_fail || wdone_all;

  // Check the claim against the tag
  // A timeout, teardown or write that ends the tag in the claim's own cycle refuses the claim.
  wire [RESV_W-1:0] claim_resv = resv_reg[claim_tag_reg];
  wire claim_get = get_reg[claim_tag_reg];
  wire claim_amo = amo_reg[claim_tag_reg];
  wire claim_aborts = abort_valid_reg && abort_match_reg[claim_tag_reg];
  wire claim_times_out = tmo_hit && (scan_tag == claim_tag_reg);
  wire claim_write_ends = wdone_ends && (wdone_index == claim_tag_reg);
  reg claim_kind_ok;

  always @(*) begin
    case (claim_kind_reg)
      CW_CLM_CHUNK: claim_kind_ok = claim_get && (claim_resv != RESV_MAX);
      CW_CLM_AMO: claim_kind_ok = claim_amo;
      CW_CLM_ACK: claim_kind_ok = !claim_get && !claim_amo;
      default: claim_kind_ok = 1'b1;
    endcase
  end

  wire claim_ok = claim_valid_reg && claim_held && !claim_fresh_reg && busy_reg[claim_tag_reg] &&
      (gen_reg[claim_tag_reg] == claim_gen_reg) && !failed_reg[claim_tag_reg] &&
      !done_reg[claim_tag_reg] && !ending_reg[claim_tag_reg] && !claim_aborts &&
      !claim_times_out && !claim_write_ends && claim_kind_ok;
  wire claim_chunk = claim_ok && (claim_kind_reg == CW_CLM_CHUNK);
  wire claim_finish = claim_ok &&
      ((claim_kind_reg == CW_CLM_AMO) || (claim_kind_reg == CW_CLM_ACK));
  wire claim_amo_ok = claim_ok && (claim_kind_reg == CW_CLM_AMO);
  wire claim_nack = claim_ok && (claim_kind_reg == CW_CLM_NACK);

  // End an atomic or put at its claim when the request has left and the output queue has
  // room. Otherwise it ends through the end stage.
  wire direct_room;
  wire direct_end = claim_finish && sent_reg[claim_tag_reg] && (!claim_amo_ok || direct_room);
  wire claim_done = claim_finish && !direct_end;

  // Keep atomic old values
  wire [CW_WORD_W-1:0] value_rd_data;

  cw_ram_1r1w #(
      .DEPTH(CW_NUM_TAGS),
      .WIDTH(CW_WORD_W)
  ) u_value (
      .clk    (clk),
      .wr_en  (claim_amo_ok),
      .wr_addr(claim_tag_reg),
      .wr_data(claim_value_reg),
      .rd_en  (ntf_rd_en),
      .rd_addr(ntf_rd_tag),
      .rd_data(value_rd_data)
  );

  // Return the claim result
  wire [CW_OFS_W:0] addr_low_sum = {1'b0, desc_addr[0+:CW_OFS_W]} + {1'b0, claim_ofs_reg};
  wire [ADDR_HIGH_W-1:0] addr_high = desc_addr[CW_OFS_W+:ADDR_HIGH_W];
  wire [ADDR_HIGH_W-1:0] addr_high_sum = addr_low_sum[CW_OFS_W] ? addr_high + 1'b1 : addr_high;

  reg res_valid_reg;
  reg res_ok_reg;
  reg [CW_ADDR_W-1:0] res_addr_reg;
  reg [CW_CTX_W-1:0] res_ctx_reg;
  reg res_bypass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      res_valid_reg <= 1'b0;
      res_ok_reg    <= 1'b0;
    end else begin
      res_valid_reg <= claim_valid_reg;
      res_ok_reg    <= claim_ok;
    end
  end

  always @(posedge clk) begin
    if (claim_valid_reg) begin
      res_addr_reg <= {addr_high_sum, addr_low_sum[CW_OFS_W-1:0]};
      res_ctx_reg    <= desc_ctx;
      res_bypass_reg <= desc[DESC_BYPASS_BIT];
    end
  end

  assign clm_res_valid = res_valid_reg;
  assign clm_res_ok    = res_ok_reg;
  assign clm_res_addr  = res_addr_reg;
  assign clm_res_ctx   = res_ctx_reg;
  assign clm_res_bypass = res_bypass_reg;

  // Hold a get's completion entry at a chunk claim
  // The claim reads the descriptor anyway, and the final B then need not wait for a read.
  wire claim_hold = claim_chunk && desc[DESC_NTF_EN_LSB+CW_NTF_EN_CMP];

  wire [CW_NE_W-1:0] hold_capture_entry;
  assign hold_capture_entry[CW_NE_DATA_LSB+:CW_WORD_W] = {
    {(CW_WORD_W - CW_ADDR_W) {1'b0}}, desc_addr
  };
  assign hold_capture_entry[CW_NE_AUX_LSB+:CW_AUX_W] = {CW_AUX_W{1'b0}};
  assign hold_capture_entry[CW_NE_PEER_NODE_LSB+:CW_NODE_W] = desc[DESC_NODE_LSB+:CW_NODE_W];
  assign hold_capture_entry[CW_NE_PEER_CTX_LSB+:CW_CTX_W] = desc[DESC_PEER_LSB+:CW_CTX_W];
  assign hold_capture_entry[CW_NE_CMD_LSB+:CW_CMD_W] = desc[DESC_CMD_LSB+:CW_CMD_W];
  assign hold_capture_entry[CW_NE_KIND_LSB+:CW_NE_KIND_W] = CW_NE_KIND_CMP;
  assign hold_capture_entry[CW_NE_LEN_LSB+:CW_LEN_W] = desc[DESC_LEN_LSB+:CW_LEN_W];
  assign hold_capture_entry[CW_NE_W-1:CW_NE_BODY_W] = {(CW_NE_W - CW_NE_BODY_W) {1'b0}};

  wire hold_hit;
  wire [CW_CTX_W-1:0] hold_ctx;
  wire hold_irq;
  wire [CW_NE_W-1:0] hold_entry;
  wire fast_end;

  cw_gtrk_hold u_hold (
      .clk          (clk),
      .rst_n        (rst_n),
      .capture      (claim_hold),
      .capture_tag  (claim_tag_reg),
      .capture_gen  (claim_gen_reg),
      .capture_ctx  (desc_ctx),
      .capture_irq  (desc[DESC_IRQ_BIT]),
      .capture_entry(hold_capture_entry),
      .look_tag     (wdone_index),
      .look_gen     (wdone_gen),
      .hit          (hold_hit),
      .hit_ctx      (hold_ctx),
      .hit_irq      (hold_irq),
      .hit_entry    (hold_entry),
      .take         (fast_end),
      .release_valid(free_valid),
      .release_tag  (free_tag)
  );

  // End a get at its final B when its entry is held and the output is free. A write still
  // reserved leaves the get to the end stage.
  wire fast_room;
  wire wdone_last = (wdone_resv == {{(RESV_W - 1) {1'b0}}, 1'b1});
  assign fast_end = wdone_all && wdone_last && hold_hit && sent_reg[wdone_index] &&
      !done_reg[wdone_index] && !ending_reg[wdone_index] && fast_room;
  wire wdone_done = wdone_all && !fast_end;

  // A write that ends the tag wins over a timeout
  wire tmo_fire = tmo_hit && !(wdone_ends && (wdone_index == scan_tag));

  // End live tags in teardown
  // A tag that ends by its own write or times out in this cycle keeps that outcome.
  wire [CW_NUM_TAGS-1:0] abort_set;

  genvar tag_index;
  generate
    for (tag_index = 0; tag_index < CW_NUM_TAGS; tag_index = tag_index + 1) begin : g_abort
      assign abort_set[tag_index] = abort_valid_reg && busy_reg[tag_index] &&
          abort_match_reg[tag_index] && !failed_reg[tag_index] &&
          !done_reg[tag_index] && !ending_reg[tag_index] &&
          !(wdone_ends && (wdone_index == tag_index)) &&
          !(tmo_hit && (scan_tag == tag_index));
    end
  endgenerate

  // End a tag when nothing is reserved, it has finished or failed, and its request has left.
  // A destination can NACK a put while its payload still streams, and a tag freed then would
  // take the old tail's sent pulse as the next owner's.
  wire [CW_NUM_TAGS-1:0] resv_clear;
  wire pick_fire;
  wire [CW_TAG_INDEX_W-1:0] pick_tag;

  generate
    for (tag_index = 0; tag_index < CW_NUM_TAGS; tag_index = tag_index + 1) begin : g_clear
      assign resv_clear[tag_index] = (resv_reg[tag_index] == {RESV_W{1'b0}});
    end
  endgenerate

  wire [CW_NUM_TAGS-1:0] end_ready = busy_reg & sent_reg & ~ending_reg & resv_clear &
      (failed_reg | done_reg);

  wire [CW_TAG_INDEX_W-1:0] look_tag;
  wire queue_hit;

  cw_gtrk_ntf u_ntf (
      .clk          (clk),
      .rst_n        (rst_n),
      .end_ready    (end_ready),
      .pick_fire    (pick_fire),
      .pick_tag     (pick_tag),
      .port_busy    (clm_valid),
      .look_tag     (look_tag),
      .look_failed  (failed_reg[look_tag]),
      .look_local   (local_reg[look_tag]),
      .look_err     (err_reg[look_tag]),
      .look_get     (get_reg[look_tag]),
      .look_amo     (amo_reg[look_tag]),
      .rd_en        (ntf_rd_en),
      .rd_tag       (ntf_rd_tag),
      .desc_ctx     (desc_ctx),
      .desc_cmd     (desc[DESC_CMD_LSB+:CW_CMD_W]),
      .desc_node    (desc[DESC_NODE_LSB+:CW_NODE_W]),
      .desc_peer_ctx(desc[DESC_PEER_LSB+:CW_CTX_W]),
      .desc_addr    (desc_addr),
      .desc_msg_high(desc[DESC_MSG_HIGH_LSB+:MSG_HIGH_W]),
      .desc_len     (desc[DESC_LEN_LSB+:CW_LEN_W]),
      .desc_irq     (desc[DESC_IRQ_BIT]),
      .desc_ntf_en  (desc[DESC_NTF_EN_LSB+:CW_NTF_EN_W]),
      .desc_value   (value_rd_data),
      .direct_stage (claim_valid_reg),
      .direct_valid (direct_end),
      .direct_notify(claim_amo_ok),
      .direct_tag   (claim_tag_reg),
      .direct_value (claim_value_reg),
      .direct_room  (direct_room),
      .fast_valid   (fast_end),
      .fast_ctx     (hold_ctx),
      .fast_irq     (hold_irq),
      .fast_entry   (hold_entry),
      .fast_room    (fast_room),
      .free_valid   (free_valid),
      .free_tag     (free_tag),
      .ntf_valid    (ntf_valid),
      .ntf_ready    (ntf_ready),
      .ntf_ctx      (ntf_ctx),
      .ntf_irq      (ntf_irq),
      .ntf_entry    (ntf_entry),
      .err_valid    (err_valid),
      .err_code     (err_code),
      .err_ctx      (err_ctx),
      .err_node     (err_node),
      .err_cmd      (err_cmd),
      .err_addr     (err_addr),
      .td_ctx       (td_ctx),
      .queue_hit    (queue_hit)
  );

  // Hold busy from allocation to free
  // The tag is freed by the end stage, at its claim or at its final B. The last two can meet
  // in one cycle on two tags.
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {CW_NUM_TAGS{1'b0}};
    end else begin
      if (free_valid) begin
        busy_reg[free_tag] <= 1'b0;
      end
      if (fast_end) begin
        busy_reg[wdone_index] <= 1'b0;
      end
      if (alloc_fire) begin
        busy_reg[pool_tag] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ending_reg <= {CW_NUM_TAGS{1'b0}};
    end else begin
      if (free_valid) begin
        ending_reg[free_tag] <= 1'b0;
      end
      if (pick_fire) begin
        ending_reg[pick_tag] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sent_reg <= {CW_NUM_TAGS{1'b0}};
    end else begin
      if (sent_valid) begin
        sent_reg[sent_index] <= 1'b1;
      end
      if (alloc_fire) begin
        sent_reg[pool_tag] <= 1'b0;
      end
    end
  end

  // Record the operation class
  always @(posedge clk) begin
    if (!rst_n) begin
      get_reg <= {CW_NUM_TAGS{1'b0}};
    end else if (alloc_fire) begin
      get_reg[pool_tag] <= alloc_get;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      amo_reg <= {CW_NUM_TAGS{1'b0}};
    end else if (alloc_fire) begin
      amo_reg[pool_tag] <= alloc_amo;
    end
  end

  // Step the generation at free
  integer gen_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (gen_index = 0; gen_index < CW_NUM_TAGS; gen_index = gen_index + 1) begin
        gen_reg[gen_index] <= {CW_GEN_W{1'b0}};
      end
    end else begin
      if (free_valid) begin
        gen_reg[free_tag] <= gen_reg[free_tag] + 1'b1;
      end
      if (fast_end) begin
        gen_reg[wdone_index] <= gen_reg[wdone_index] + 1'b1;
      end
    end
  end

  // Record the first end code
  // A claim is refused in a cycle that sets a code, so a NACK never meets another cause.
  // Otherwise a write error wins over a timeout, and a timeout over teardown.
  integer abort_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      failed_reg <= {CW_NUM_TAGS{1'b0}};
    end else begin
      failed_reg <= failed_reg | abort_set;
      if (tmo_fire) begin
        failed_reg[scan_tag] <= 1'b1;
      end
      if (claim_nack) begin
        failed_reg[claim_tag_reg] <= 1'b1;
      end
      if (wdone_fail) begin
        failed_reg[wdone_index] <= 1'b1;
      end
      if (alloc_fire) begin
        failed_reg[pool_tag] <= 1'b0;
      end
    end
  end

  wire wdone_first = wdone_fail && !failed_reg[wdone_index];

  always @(posedge clk) begin
    if (!rst_n) begin
      local_reg <= {CW_NUM_TAGS{1'b0}};
    end else begin
      local_reg <= local_reg | abort_set;
      if (tmo_fire) begin
        local_reg[scan_tag] <= 1'b1;
      end
      if (claim_nack) begin
        local_reg[claim_tag_reg] <= 1'b0;
      end
      if (wdone_first) begin
        local_reg[wdone_index] <= 1'b1;
      end
      if (alloc_fire) begin
        local_reg[pool_tag] <= 1'b0;
      end
    end
  end

  integer err_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (err_index = 0; err_index < CW_NUM_TAGS; err_index = err_index + 1) begin
        err_reg[err_index] <= CW_ERR_NONE;
      end
    end else begin
      for (abort_index = 0; abort_index < CW_NUM_TAGS; abort_index = abort_index + 1) begin
        if (abort_set[abort_index]) begin
          err_reg[abort_index] <= CW_ERR_ABORTED;
        end
      end
      if (tmo_fire) begin
        err_reg[scan_tag] <= CW_ERR_TIMEOUT;
      end
      if (claim_nack) begin
        err_reg[claim_tag_reg] <= claim_err_reg;
      end
      if (wdone_first) begin
        err_reg[wdone_index] <= wdone_err;
      end
      if (alloc_fire) begin
        err_reg[pool_tag] <= CW_ERR_NONE;
      end
    end
  end

  // Mark success for the end stage
  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg <= {CW_NUM_TAGS{1'b0}};
    end else begin
      if (claim_done) begin
        done_reg[claim_tag_reg] <= 1'b1;
      end
      if (wdone_done) begin
        done_reg[wdone_index] <= 1'b1;
      end
      if (alloc_fire) begin
        done_reg[pool_tag] <= 1'b0;
      end
    end
  end

  // Count reservations
  // A claim and a release of one tag in the same cycle cancel.
  wire resv_both = claim_chunk && wdone_ok && (claim_tag_reg == wdone_index);

  integer resv_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (resv_index = 0; resv_index < CW_NUM_TAGS; resv_index = resv_index + 1) begin
        resv_reg[resv_index] <= {RESV_W{1'b0}};
      end
    end else begin
      if (wdone_ok && !resv_both) begin
        resv_reg[wdone_index] <= wdone_resv - 1'b1;
      end
      if (claim_chunk && !resv_both) begin
        resv_reg[claim_tag_reg] <= claim_resv + 1'b1;
      end
      if (alloc_fire) begin
        resv_reg[pool_tag] <= {RESV_W{1'b0}};
      end
    end
  end

  // Count down bytes left
  integer left_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (left_index = 0; left_index < CW_NUM_TAGS; left_index = left_index + 1) begin
        left_reg[left_index] <= {CW_LEN_W{1'b0}};
      end
    end else begin
      if (wdone_count) begin
        left_reg[wdone_index] <= wdone_left_next;
      end
      if (alloc_fire) begin
        left_reg[pool_tag] <= alloc_len;
      end
    end
  end

  assign tag_busy = busy_reg;

  // Keep each tag's context
  always @(posedge clk) begin
    if (alloc_fire) begin
      ctx_reg[pool_tag] <= alloc_ctx;
    end
  end

  // Look for a busy tag of the context
  // A tag taken in this cycle is matched on the allocation port because it is not busy yet.
  wire [CW_NUM_TAGS-1:0] ctx_match;
  wire [CW_NUM_TAGS-1:0] td_match;
  wire td_alloc_match = (alloc_ctx == td_ctx);
  wire td_alloc_hit = alloc_fire && td_alloc_match;

  generate
    for (tag_index = 0; tag_index < CW_NUM_TAGS; tag_index = tag_index + 1) begin : g_td
      assign ctx_match[tag_index] = (ctx_reg[tag_index] == td_ctx);
      assign td_match[tag_index]  = busy_reg[tag_index] && ctx_match[tag_index];
    end
  endgenerate

  wire td_hit = (td_match != {CW_NUM_TAGS{1'b0}}) || td_alloc_hit || queue_hit;

  // Register the match for the abort stage
  // A tag allocated in this cycle takes the allocation port's compare, because its context
  // register is written at the same edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      abort_match_reg <= {CW_NUM_TAGS{1'b0}};
    end else begin
      abort_match_reg <= ctx_match;
      if (alloc_fire) begin
        abort_match_reg[pool_tag] <= td_alloc_match;
      end
    end
  end

  // Answer for the checked context only
  reg td_clear_reg;
  reg [CW_CTX_W-1:0] td_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      td_clear_reg <= 1'b0;
      td_ctx_reg   <= {CW_CTX_W{1'b0}};
    end else begin
      td_clear_reg <= !td_hit;
      td_ctx_reg   <= td_ctx;
    end
  end

  assign td_tags_clear = td_clear_reg && (td_ctx_reg == td_ctx) && !td_alloc_hit;


endmodule
