// Get tracker end-of-tag stage

module cw_gtrk_ntf (
    clk,
    rst_n,
    end_ready,
    pick_fire,
    pick_tag,
    port_busy,
    look_tag,
    look_failed,
    look_local,
    look_err,
    look_get,
    look_amo,
    rd_en,
    rd_tag,
    desc_ctx,
    desc_cmd,
    desc_node,
    desc_peer_ctx,
    desc_addr,
    desc_msg_high,
    desc_len,
    desc_irq,
    desc_ntf_en,
    desc_value,
    direct_stage,
    direct_valid,
    direct_notify,
    direct_tag,
    direct_value,
    direct_room,
    fast_valid,
    fast_ctx,
    fast_irq,
    fast_entry,
    fast_room,
    free_valid,
    free_tag,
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
    td_ctx,
    queue_hit
);

  `include "cw_rma_defs.vh"

  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam integer OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam integer OUT_W = CW_CTX_W + 1 + CW_NE_W;
  localparam integer NE_RSVD_LSB = CW_NE_LEN_LSB + CW_LEN_W;
  localparam integer NE_RSVD_W = CW_NE_PHASE_BIT - NE_RSVD_LSB;
  localparam integer MSG_HIGH_W = CW_WORD_W - CW_ADDR_W;

  input wire clk;
  input wire rst_n;

  // Tags ready to end
  input wire [CW_NUM_TAGS-1:0] end_ready;
  output wire pick_fire;
  output wire [CW_TAG_INDEX_W-1:0] pick_tag;

  // State of the tag being read
  input wire port_busy;
  output wire [CW_TAG_INDEX_W-1:0] look_tag;
  input wire look_failed;
  input wire look_local;
  input wire [CW_ERR_W-1:0] look_err;
  input wire look_get;
  input wire look_amo;

  // Descriptor and value reads (data one cycle after rd_en)
  output wire rd_en;
  output wire [CW_TAG_INDEX_W-1:0] rd_tag;
  input wire [CW_CTX_W-1:0] desc_ctx;
  input wire [CW_CMD_W-1:0] desc_cmd;
  input wire [CW_NODE_W-1:0] desc_node;
  input wire [CW_CTX_W-1:0] desc_peer_ctx;
  input wire [CW_ADDR_W-1:0] desc_addr;
  input wire [MSG_HIGH_W-1:0] desc_msg_high;
  input wire [CW_LEN_W-1:0] desc_len;
  input wire desc_irq;
  input wire [CW_NTF_EN_W-1:0] desc_ntf_en;
  input wire [CW_WORD_W-1:0] desc_value;

  // Direct end at a claim
  input wire direct_stage;
  input wire direct_valid;
  input wire direct_notify;
  input wire [CW_TAG_INDEX_W-1:0] direct_tag;
  input wire [CW_WORD_W-1:0] direct_value;
  output wire direct_room;

  // Fast get completion at the final write
  input wire fast_valid;
  input wire [CW_CTX_W-1:0] fast_ctx;
  input wire fast_irq;
  input wire [CW_NE_W-1:0] fast_entry;
  output wire fast_room;

  // Tag return to the pool
  output wire free_valid;
  output wire [CW_TAG_INDEX_W-1:0] free_tag;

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

  // Teardown check of queued requests
  input wire [CW_CTX_W-1:0] td_ctx;
  output wire queue_hit;

  // Pick round robin
  reg [CW_TAG_INDEX_W-1:0] start_reg;
  wire pick_found;

  cw_gtrk_pick u_pick (
      .request(end_ready),
      .start  (start_reg),
      .found  (pick_found),
      .index  (pick_tag)
  );

  reg wait_valid_reg;
  reg [CW_TAG_INDEX_W-1:0] wait_tag_reg;
  reg build_valid_reg;
  reg [CW_TAG_INDEX_W-1:0] build_tag_reg;
  reg build_failed_reg;
  reg build_local_reg;
  reg [CW_ERR_W-1:0] build_err_reg;
  reg build_get_reg;
  reg build_amo_reg;

  wire [OUT_COUNT_W-1:0] out_count;

  // Read the descriptor when the claim path leaves the port free
  // A put that ends by its ACK sends nothing and needs no queue room. A claim in its check
  // stage can push an entry, so it holds a place too, which keeps the claim check off this path.
  wire quiet = !look_failed && !look_get && !look_amo;
  wire room = ({1'b0, out_count} + {{OUT_COUNT_W{1'b0}}, build_valid_reg} +
      {{OUT_COUNT_W{1'b0}}, direct_stage}) < OUT_DEPTH[OUT_COUNT_W:0];
  wire issue = wait_valid_reg && !port_busy && (quiet || room);

  assign pick_fire = pick_found && (!wait_valid_reg || issue);
  assign look_tag = wait_tag_reg;
  assign rd_en = issue;
  assign rd_tag = wait_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_reg <= {CW_TAG_INDEX_W{1'b0}};
    end else if (pick_fire) begin
      start_reg <= pick_tag + 1'b1;
    end
  end

  // Wait for the read port
  always @(posedge clk) begin
    if (!rst_n) begin
      wait_valid_reg <= 1'b0;
      wait_tag_reg   <= {CW_TAG_INDEX_W{1'b0}};
    end else begin
      wait_valid_reg <= pick_fire || (wait_valid_reg && !issue);
      if (pick_fire) begin
        wait_tag_reg <= pick_tag;
      end
    end
  end

  // Carry tag state to build
  always @(posedge clk) begin
    if (!rst_n) begin
      build_valid_reg  <= 1'b0;
      build_tag_reg    <= {CW_TAG_INDEX_W{1'b0}};
      build_failed_reg <= 1'b0;
      build_local_reg  <= 1'b0;
      build_err_reg    <= {CW_ERR_W{1'b0}};
      build_get_reg    <= 1'b0;
      build_amo_reg    <= 1'b0;
    end else begin
      build_valid_reg <= issue;
      if (issue) begin
        build_tag_reg    <= wait_tag_reg;
        build_failed_reg <= look_failed;
        build_local_reg  <= look_local;
        build_err_reg    <= look_err;
        build_get_reg    <= look_get;
        build_amo_reg    <= look_amo;
      end
    end
  end

  // Build the entry
  // A direct end never meets the build stage because the descriptor port is issued only in
  // cycles without a claim.
  wire end_valid = build_valid_reg || direct_valid;
  wire end_failed = !direct_valid && build_failed_reg;
  wire end_get = !direct_valid && build_get_reg;
  wire end_amo = direct_valid ? direct_notify : build_amo_reg;
  wire [CW_WORD_W-1:0] end_value = direct_valid ? direct_value : desc_value;
  wire notify = end_failed || end_amo || (end_get && desc_ntf_en[CW_NTF_EN_CMP]);
  // Give a send's message word in place of the address
  wire desc_send = (desc_cmd == CW_CMD_SEND);
  wire [MSG_HIGH_W-1:0] entry_high = desc_send ? desc_msg_high : {MSG_HIGH_W{1'b0}};
  wire [CW_WORD_W-1:0] entry_data = (end_amo && !end_failed) ? end_value : {entry_high, desc_addr};
  wire [CW_AUX_W-1:0] entry_aux = end_failed ?
      {{(CW_AUX_W - CW_ERR_W) {1'b0}}, build_err_reg} : {CW_AUX_W{1'b0}};
  wire [CW_NE_KIND_W-1:0] entry_kind = end_failed ? CW_NE_KIND_ERR : CW_NE_KIND_CMP;

  wire [CW_NE_W-1:0] entry;
  assign entry[CW_NE_DATA_LSB+:CW_WORD_W] = entry_data;
  assign entry[CW_NE_AUX_LSB+:CW_AUX_W] = entry_aux;
  assign entry[CW_NE_PEER_NODE_LSB+:CW_NODE_W] = desc_node;
  assign entry[CW_NE_PEER_CTX_LSB+:CW_CTX_W] = desc_peer_ctx;
  assign entry[CW_NE_CMD_LSB+:CW_CMD_W] = desc_cmd;
  assign entry[CW_NE_KIND_LSB+:CW_NE_KIND_W] = entry_kind;
  assign entry[CW_NE_LEN_LSB+:CW_LEN_W] = desc_len;
  assign entry[NE_RSVD_LSB+:NE_RSVD_W] = {NE_RSVD_W{1'b0}};
  assign entry[CW_NE_PHASE_BIT] = 1'b0;

  wire [OUT_W-1:0] out_data;
  wire out_valid;
  wire out_take;
  wire out_ready;

  cw_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(end_valid && notify),
      .s_ready(out_ready),
      .s_data ({desc_ctx, desc_irq, entry}),
      .m_valid(out_valid),
      .m_ready(out_take),
      .m_data (out_data),
      .count  (out_count)
  );

  assign direct_room = out_ready;

  // Present a fast completion at once when nothing else is offered, and hold it while the
  // engine is busy. The queue waits behind a held one, so an offered request never changes.
  // The common skid buffer is not used here because its output is registered, which would
  // present the completion a cycle after its final B and add that cycle to the entry latency.
  reg fast_hold_reg;
  reg [OUT_W-1:0] fast_data_reg;
  wire [OUT_W-1:0] fast_data = {fast_ctx, fast_irq, fast_entry};

  assign fast_room = !fast_hold_reg && !out_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      fast_hold_reg <= 1'b0;
    end else begin
      fast_hold_reg <= (fast_hold_reg || fast_valid) && !ntf_ready;
    end
  end

  always @(posedge clk) begin
    if (fast_valid) begin
      fast_data_reg <= fast_data;
    end
  end

  wire [OUT_W-1:0] ntf_data = fast_hold_reg ? fast_data_reg : (fast_valid ? fast_data : out_data);

  assign ntf_valid = fast_hold_reg || fast_valid || out_valid;
  assign out_take  = ntf_ready && !fast_hold_reg && !fast_valid;

  // Queued request contexts
  reg [CW_CTX_W-1:0] queue_ctx_reg[0:OUT_DEPTH-1];
  reg [OUT_DEPTH-1:0] queue_live_reg;
  reg [OUT_PTR_W-1:0] queue_wr_reg;
  reg [OUT_PTR_W-1:0] queue_rd_reg;
  wire queue_push = end_valid && notify;
  wire queue_pop = out_valid && out_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_live_reg <= {OUT_DEPTH{1'b0}};
      queue_wr_reg   <= {OUT_PTR_W{1'b0}};
      queue_rd_reg   <= {OUT_PTR_W{1'b0}};
    end else begin
      if (queue_push) begin
        queue_wr_reg <= queue_wr_reg + 1'b1;
      end
      if (queue_pop) begin
        queue_rd_reg <= queue_rd_reg + 1'b1;
      end
      if (queue_pop) begin
        queue_live_reg[queue_rd_reg] <= 1'b0;
      end
      if (queue_push) begin
        queue_live_reg[queue_wr_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (queue_push) begin
      queue_ctx_reg[queue_wr_reg] <= desc_ctx;
    end
  end

  reg queue_match;
  integer queue_index;

  always @(*) begin
    queue_match = fast_hold_reg && (fast_data_reg[CW_NE_W+1+:CW_CTX_W] == td_ctx);
    for (queue_index = 0; queue_index < OUT_DEPTH; queue_index = queue_index + 1) begin
      if (queue_live_reg[queue_index] && (queue_ctx_reg[queue_index] == td_ctx)) begin
        queue_match = 1'b1;
      end
    end
  end

  assign queue_hit = queue_match;

  assign ntf_ctx = ntf_data[CW_NE_W+1+:CW_CTX_W];
  assign ntf_irq = ntf_data[CW_NE_W];
  assign ntf_entry = ntf_data[0+:CW_NE_W];

  // Free the tag once queued
  assign free_valid = end_valid;
  assign free_tag = direct_valid ? direct_tag : build_tag_reg;

  // Report failures found here
  reg                 err_valid_reg;
  reg [ CW_ERR_W-1:0] err_code_reg;
  reg [ CW_CTX_W-1:0] err_ctx_reg;
  reg [CW_NODE_W-1:0] err_node_reg;
  reg [ CW_CMD_W-1:0] err_cmd_reg;
  reg [CW_ADDR_W-1:0] err_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_code_reg  <= {CW_ERR_W{1'b0}};
      err_ctx_reg   <= {CW_CTX_W{1'b0}};
      err_node_reg  <= {CW_NODE_W{1'b0}};
      err_cmd_reg   <= {CW_CMD_W{1'b0}};
      err_addr_reg  <= {CW_ADDR_W{1'b0}};
    end else begin
      err_valid_reg <= build_valid_reg && build_failed_reg && build_local_reg;
      if (build_valid_reg) begin
        err_code_reg <= build_err_reg;
        err_ctx_reg  <= desc_ctx;
        err_node_reg <= desc_node;
        err_cmd_reg  <= desc_cmd;
        err_addr_reg <= desc_send ? {CW_ADDR_W{1'b0}} : desc_addr;
      end
    end
  end

  assign err_valid = err_valid_reg;
  assign err_code  = err_code_reg;
  assign err_ctx   = err_ctx_reg;
  assign err_node  = err_node_reg;
  assign err_cmd   = err_cmd_reg;
  assign err_addr  = err_addr_reg;

endmodule
