// Completer retire properties

module cw_cmp_slot_prop_chk #(
    parameter integer SLOTS = 64,
    parameter integer SLOT_W = 6,
    parameter integer B_FIFO_DEPTH = 64
) (
    clk,
    rst_n,
    alloc,
    slot_next,
    alloc_ctx,
    alloc_tag,
    issue_valid,
    issue_slot,
    s_wr_bvalid,
    b_slot,
    retire_pick,
    retire_slot,
    pair_pick,
    pair_slot,
    raise_pick,
    raise_slot,
    ntf_load,
    mw_valid_reg,
    mw_busy_reg,
    ret_valid,
    ret_ready,
    ret_tag,
    m_ntf_valid,
    m_ntf_ctx
);

  `include "cw_rma_defs.vh"

  localparam integer OUT_W = $clog2(B_FIFO_DEPTH + 1);
  localparam integer OWED_DEPTH = 4;
  localparam integer OWED_W = 3;

  input wire clk;
  input wire rst_n;
  input wire alloc;
  input wire [SLOT_W-1:0] slot_next;
  input wire [CW_CTX_W-1:0] alloc_ctx;
  input wire [CW_TAG_W-1:0] alloc_tag;
  input wire issue_valid;
  input wire [SLOT_W-1:0] issue_slot;
  input wire s_wr_bvalid;
  input wire [SLOT_W-1:0] b_slot;
  input wire retire_pick;
  input wire [SLOT_W-1:0] retire_slot;
  input wire pair_pick;
  input wire [SLOT_W-1:0] pair_slot;
  input wire raise_pick;
  input wire [SLOT_W-1:0] raise_slot;
  input wire ntf_load;
  input wire mw_valid_reg;
  input wire mw_busy_reg;
  input wire ret_valid;
  input wire ret_ready;
  input wire [CW_TAG_W-1:0] ret_tag;
  input wire m_ntf_valid;
  input wire [CW_CTX_W-1:0] m_ntf_ctx;

  // Model the live slots in allocation order
  reg [SLOTS-1:0] live_reg;
  reg [SLOT_W-1:0] oldest_reg;

  // Count the open writes per slot. A B is charged to the slot at the head of the unit's own
  // AW-order queue, which is a plain flop FIFO.
  reg [OUT_W-1:0] open_reg[0:SLOTS-1];

  // Keep the tag and context each slot was given
  reg [CW_TAG_W-1:0] tag_reg[0:SLOTS-1];
  reg [CW_CTX_W-1:0] ctx_reg[0:SLOTS-1];

  // Queue the tags of retired slots until their reply is taken
  reg [CW_TAG_W-1:0] owed_tag_reg[0:OWED_DEPTH-1];
  reg [OWED_W-1:0] owed_count_reg;
  reg [CW_CTX_W-1:0] ntf_ctx_reg;

  wire [SLOT_W-1:0] oldest_next = oldest_reg + 1'b1;
  wire [OUT_W-1:0] retire_open = open_reg[retire_slot];
  wire retire_b = s_wr_bvalid && (b_slot == retire_slot);
  wire [OUT_W-1:0] retire_left = retire_open - {{(OUT_W - 1) {1'b0}}, retire_b};
  wire retire_live = live_reg[retire_slot];
  wire [OUT_W-1:0] pair_open = open_reg[pair_slot];
  wire pair_b = s_wr_bvalid && (b_slot == pair_slot);
  wire [OUT_W-1:0] pair_left = pair_open - {{(OUT_W - 1) {1'b0}}, pair_b};
  wire pair_live = live_reg[pair_slot];
  wire mw_end_window = mw_busy_reg && !mw_valid_reg;
  wire reply_take = ret_valid && ret_ready;
  wire [CW_TAG_W-1:0] owed_front = owed_tag_reg[0];
  wire raise_known = (raise_slot == retire_slot) || (pair_pick && (raise_slot == pair_slot));

  // Flag writes open on a slot that is no longer live
  reg free_busy;
  integer slot;

  always @* begin
    free_busy = 1'b0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (!live_reg[slot] && (open_reg[slot] != {OUT_W{1'b0}})) begin
        free_busy = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg   <= {SLOTS{1'b0}};
      oldest_reg <= {SLOT_W{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        open_reg[slot] <= {OUT_W{1'b0}};
      end
    end else begin
      if (retire_pick) begin
        live_reg[retire_slot] <= 1'b0;
        oldest_reg <= oldest_next + {{(SLOT_W - 1) {1'b0}}, pair_pick};
      end
      if (pair_pick) begin
        live_reg[pair_slot] <= 1'b0;
      end
      if (alloc) begin
        live_reg[slot_next] <= 1'b1;
      end
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        open_reg[slot] <= open_reg[slot] +
            {{(OUT_W - 1) {1'b0}}, issue_valid && (issue_slot == slot[SLOT_W-1:0])} -
            {{(OUT_W - 1) {1'b0}}, s_wr_bvalid && (b_slot == slot[SLOT_W-1:0])};
      end
    end
  end

  always @(posedge clk) begin
    if (alloc) begin
      tag_reg[slot_next] <= alloc_tag;
      ctx_reg[slot_next] <= alloc_ctx;
    end
    if (raise_pick) begin
      ntf_ctx_reg <= ctx_reg[raise_slot];
    end
  end

  // Push up to two retired tags and pop the taken reply
  integer place;
  reg [CW_TAG_W-1:0] owed_shift[0:OWED_DEPTH-1];
  reg [OWED_W-1:0] owed_left;

  always @* begin
    for (place = 0; place < OWED_DEPTH; place = place + 1) begin
      owed_shift[place] = owed_tag_reg[place];
    end
    owed_left = owed_count_reg;
    if (reply_take && (owed_count_reg != {OWED_W{1'b0}})) begin
      for (place = 0; place < OWED_DEPTH - 1; place = place + 1) begin
        owed_shift[place] = owed_tag_reg[place+1];
      end
      owed_left = owed_count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_count_reg <= {OWED_W{1'b0}};
    end else begin
      for (place = 0; place < OWED_DEPTH; place = place + 1) begin
        owed_tag_reg[place] <= owed_shift[place];
        if (retire_pick && (place[OWED_W-1:0] == owed_left)) begin
          owed_tag_reg[place] <= tag_reg[retire_slot];
        end
        if (pair_pick && (place[OWED_W-1:0] == owed_left + 1'b1)) begin
          owed_tag_reg[place] <= tag_reg[pair_slot];
        end
      end
      owed_count_reg <= owed_left + {{(OWED_W - 1) {1'b0}}, retire_pick} +
          {{(OWED_W - 1) {1'b0}}, pair_pick};
    end
  end

`ifdef FORMAL
  // Check that slots retire oldest first, each after the B of its last write
  cmp_retire_order :
  assert property (@(posedge clk) !rst_n || !retire_pick ||
                   (retire_live && (retire_slot == oldest_reg)));
  cmp_retire_drained :
  assert property (@(posedge clk) !rst_n || !retire_pick || (retire_left == {OUT_W{1'b0}}));

  // Check that the second retire is the next slot and comes only with the oldest
  cmp_pair_order :
  assert property (@(posedge clk) !rst_n || !pair_pick ||
                   (retire_pick && pair_live && (pair_slot == oldest_next)));
  cmp_pair_drained :
  assert property (@(posedge clk) !rst_n || !pair_pick || (pair_left == {OUT_W{1'b0}}));

  // Check that no older slot keeps a write open and no notification comes before a retire
  cmp_free_quiet :
  assert property (@(posedge clk) !rst_n || !free_busy);
  cmp_ntf_retired :
  assert property (@(posedge clk) !rst_n || !ntf_load || retire_pick || mw_end_window);
  cmp_raise_retired :
  assert property (@(posedge clk) !rst_n || !raise_pick || (retire_pick && raise_known));

  // Check one reply per retired slot, in retire order, and each entry for its own slot
  cmp_reply_owed :
  assert property (@(posedge clk) !rst_n ||
                   ((owed_count_reg != {OWED_W{1'b0}}) == (ret_valid || mw_busy_reg)));
  cmp_reply_tag :
  assert property (@(posedge clk) !rst_n || !reply_take || (ret_tag == owed_front));
  cmp_reply_bound :
  assert property (@(posedge clk) !rst_n || (owed_count_reg <= 3'd2));
  cmp_entry_ctx :
  assert property (@(posedge clk) !rst_n || !m_ntf_valid || (m_ntf_ctx == ntf_ctx_reg));
`else
  // Check that slots retire oldest first, each after the B of its last write
  cmp_retire_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_pick |-> retire_live && retire_slot == oldest_reg);
  cmp_retire_drained :
  assert property (@(posedge clk) disable iff (!rst_n) retire_pick |-> retire_left == '0);

  // Check that the second retire is the next slot and comes only with the oldest
  cmp_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_pick |-> retire_pick && pair_live && pair_slot == oldest_next);
  cmp_pair_drained :
  assert property (@(posedge clk) disable iff (!rst_n) pair_pick |-> pair_left == '0);

  // Check that no older slot keeps a write open and no notification comes before a retire
  cmp_free_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !free_busy);
  cmp_ntf_retired :
  assert property (@(posedge clk) disable iff (!rst_n) ntf_load |-> retire_pick || mw_end_window);
  cmp_raise_retired :
  assert property (@(posedge clk) disable iff (!rst_n) raise_pick |-> retire_pick && raise_known);

  // Check one reply per retired slot, in retire order, and each entry for its own slot
  cmp_reply_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (owed_count_reg != '0) == (ret_valid || mw_busy_reg));
  cmp_reply_tag :
  assert property (@(posedge clk) disable iff (!rst_n) reply_take |-> ret_tag == owed_front);
  cmp_reply_bound :
  assert property (@(posedge clk) disable iff (!rst_n) owed_count_reg <= 3'd2);
  cmp_entry_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) m_ntf_valid |-> m_ntf_ctx == ntf_ctx_reg);
`endif

endmodule

bind cw_cmp_slot cw_cmp_slot_prop_chk #(
    .SLOTS       (SLOTS),
    .SLOT_W      (SLOT_W),
    .B_FIFO_DEPTH(B_FIFO_DEPTH)
) u_cw_cmp_slot_prop_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .alloc       (alloc),
    .slot_next   (slot_next),
    .alloc_ctx   (alloc_ctx),
    .alloc_tag   (alloc_tag),
    .issue_valid (issue_valid),
    .issue_slot  (issue_slot),
    .s_wr_bvalid (s_wr_bvalid),
    .b_slot      (b_slot),
    .retire_pick (retire_pick),
    .retire_slot (retire_slot),
    .pair_pick   (pair_pick),
    .pair_slot   (retire_next_reg),
    .raise_pick  (raise_pick),
    .raise_slot  (raise_slot),
    .ntf_load    (ntf_load),
    .mw_valid_reg(mw_valid_reg),
    .mw_busy_reg (mw_busy_reg),
    .ret_valid   (ret_valid),
    .ret_ready   (ret_ready),
    .ret_tag     (ret_tag),
    .m_ntf_valid (m_ntf_valid),
    .m_ntf_ctx   (m_ntf_ctx)
);
