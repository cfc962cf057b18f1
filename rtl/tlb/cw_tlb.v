// Translation unit

module cw_tlb (
    clk,
    rst_n,
    tt_base,
    tt_size,
    s_lk_valid,
    s_lk_ready,
    s_lk_page,
    s_lk_ctx,
    s_lk_read,
    s_lk_write,
    m_res_valid,
    m_res_ready,
    m_res_frame,
    m_res_fault,
    m_res_epoch,
    s_rel_valid,
    s_rel_epoch,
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
    s_inv_valid,
    s_inv_kind,
    s_inv_ctx,
    s_inv_page,
    inv_busy,
    inv_done
);

  `include "cw_rma_defs.vh"

  localparam integer CLIENTS = CW_TLB_CLIENTS;
  localparam integer CLIENT_W = $clog2(CLIENTS);
  localparam integer RBUF_DEPTH = 8;
  localparam integer SLOT_W = $clog2(RBUF_DEPTH);
  localparam integer RBUF_COUNT_W = $clog2(RBUF_DEPTH + 1);
  localparam integer WALK_W = $clog2(CW_TLB_WALKS);
  localparam integer WAY_SEL_W = $clog2(CW_TLB_WAYS);
  localparam integer CHARGE_W = 16;
  localparam integer TAG_W = CW_PAGE_NUM_W - CW_TLB_SET_W;
  localparam integer WAY_TAG_LSB = 0;
  localparam integer WAY_OWNER_LSB = TAG_W;
  localparam integer WAY_READ_BIT = WAY_OWNER_LSB + CW_CTX_W;
  localparam integer WAY_WRITE_BIT = WAY_READ_BIT + 1;
  localparam integer WAY_FRAME_LSB = WAY_WRITE_BIT + 1;
  localparam integer WAY_W = WAY_FRAME_LSB + CW_FRAME_W;
  localparam integer ROW_W = CW_TLB_WAYS * WAY_W;

  input wire clk;
  input wire rst_n;

  // Table location
  input wire [CW_ADDR_W-1:0] tt_base;
  input wire [CW_TT_SIZE_W-1:0] tt_size;

  // Lookups
  input wire [CLIENTS-1:0] s_lk_valid;
  output wire [CLIENTS-1:0] s_lk_ready;
  input wire [CLIENTS*CW_PAGE_NUM_W-1:0] s_lk_page;
  input wire [CLIENTS*CW_CTX_W-1:0] s_lk_ctx;
  input wire [CLIENTS-1:0] s_lk_read;
  input wire [CLIENTS-1:0] s_lk_write;

  // Results
  output wire [CLIENTS-1:0] m_res_valid;
  input wire [CLIENTS-1:0] m_res_ready;
  output wire [CLIENTS*CW_FRAME_W-1:0] m_res_frame;
  output wire [CLIENTS-1:0] m_res_fault;
  output wire [CLIENTS-1:0] m_res_epoch;

  // Releases
  input wire [CLIENTS-1:0] s_rel_valid;
  input wire [CLIENTS-1:0] s_rel_epoch;

  // Table reads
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

  // Invalidation
  input wire s_inv_valid;
  input wire [CW_INV_KIND_W-1:0] s_inv_kind;
  input wire [CW_CTX_W-1:0] s_inv_ctx;
  input wire [CW_PAGE_NUM_W-1:0] s_inv_page;
  output wire inv_busy;
  output wire inv_done;

  integer client;
  integer way;
  genvar gc;

  // Unit wiring
  wire epoch;
  wire old_epoch;
  wire page_read;
  wire clear_all;
  wire mark_stale;
  wire sweep_want;
  wire [CW_TLB_SET_W-1:0] sweep_set;
  wire [CW_CTX_W-1:0] sweep_ctx;
  wire sweep_cleared;
  wire [CW_TLB_SET_W-1:0] sweep_cleared_set;
  wire [CHARGE_W-1:0] count0;
  wire [CHARGE_W-1:0] count1;
  wire join_hit;
  wire [WALK_W-1:0] join_walk;
  wire free_any;
  wire [WALK_W-1:0] free_walk;
  wire ret_valid;
  wire [WALK_W-1:0] ret_walk;
  wire [CW_PAGE_NUM_W-1:0] ret_page;
  wire [CW_TTE_W-1:0] ret_tte;
  wire ret_error;
  wire ret_stale;
  wire ret_epoch;
  wire [CW_TLB_WALKS-1:0] walk_busy;
  wire [ROW_W-1:0] rd_row;
  wire [CW_TLB_WAYS-1:0] sample_valid;
  wire fill_write;
  wire [CW_TLB_SET_W-1:0] fill_write_set;
  wire [CLIENTS-1:0] space;
  wire [CLIENTS*SLOT_W-1:0] alloc_slot;
  wire [CLIENTS*RBUF_COUNT_W-1:0] rbuf_count;

  // Round-robin lookup arbitration
  wire [CLIENTS-1:0] lk_request = s_lk_valid & space;
  wire [CLIENTS-1:0] grant;
  wire lk_any = |lk_request;
  wire accept;

  cw_rr_arb #(
      .N(CLIENTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (lk_request),
      .advance(accept),
      .grant  (grant)
  );

  // Select the granted lookup
  reg [CLIENT_W-1:0] grant_client;
  reg [CW_PAGE_NUM_W-1:0] grant_page;
  reg [CW_CTX_W-1:0] grant_ctx;
  reg grant_read;
  reg grant_write;
  reg [SLOT_W-1:0] grant_slot;

  always @* begin
    grant_client = {CLIENT_W{1'b0}};
    grant_page   = {CW_PAGE_NUM_W{1'b0}};
    grant_ctx    = {CW_CTX_W{1'b0}};
    grant_read   = 1'b0;
    grant_write  = 1'b0;
    grant_slot   = {SLOT_W{1'b0}};
    for (client = 0; client < CLIENTS; client = client + 1) begin
      if (grant[client]) begin
        grant_client = grant_client | client[CLIENT_W-1:0];
        grant_page   = grant_page | s_lk_page[client*CW_PAGE_NUM_W+:CW_PAGE_NUM_W];
        grant_ctx    = grant_ctx | s_lk_ctx[client*CW_CTX_W+:CW_CTX_W];
        grant_read   = grant_read | s_lk_read[client];
        grant_write  = grant_write | s_lk_write[client];
        grant_slot   = grant_slot | alloc_slot[client*SLOT_W+:SLOT_W];
      end
    end
  end

  wire grant_range_fault = (grant_page >= {{(CW_PAGE_NUM_W - CW_TT_SIZE_W) {1'b0}}, tt_size});

  // Compare stage registers
  reg cmp_valid_reg;
  reg cmp_held_reg;
  reg [CLIENT_W-1:0] cmp_client_reg;
  reg [SLOT_W-1:0] cmp_slot_reg;
  reg [CW_PAGE_NUM_W-1:0] cmp_page_reg;
  reg [CW_CTX_W-1:0] cmp_ctx_reg;
  reg cmp_read_reg;
  reg cmp_write_reg;
  reg cmp_range_reg;
  reg [CW_TLB_WAYS-1:0] cmp_valid_mask_reg;

  // Compare the ways of the set
  wire [TAG_W-1:0] cmp_tag = cmp_page_reg[CW_TLB_SET_W+:TAG_W];
  reg [CW_TLB_WAYS-1:0] hit_vec;
  reg [WAY_SEL_W-1:0] hit_way;
  reg [WAY_W-1:0] hit_entry;

  // Find the hit way
  always @* begin
    hit_way = {WAY_SEL_W{1'b0}};
    for (way = CW_TLB_WAYS - 1; way >= 0; way = way - 1) begin
      hit_vec[way] = cmp_valid_mask_reg[way] && !cmp_held_reg &&
          (rd_row[way*WAY_W+WAY_TAG_LSB+:TAG_W] == cmp_tag);
      if (hit_vec[way]) begin
        hit_way = way[WAY_SEL_W-1:0];
      end
    end
    hit_entry = rd_row[hit_way*WAY_W+:WAY_W];
  end

  // Forward fills written in the set-read cycle or in this one
  wire fwd_fill;
  wire [CW_PAGE_NUM_W-1:0] fwd_fill_page;
  wire [WAY_W-1:0] fwd_fill_entry;
  wire fwd_last;
  wire [CW_TLB_SET_W-1:0] fwd_last_set;
  wire [WAY_W-1:0] fwd_last_entry;
  wire fill_match = fwd_fill && (fwd_fill_page == cmp_page_reg);
  wire last_match = fwd_last && (fwd_last_set == cmp_page_reg[0+:CW_TLB_SET_W]) &&
      (fwd_last_entry[WAY_TAG_LSB+:TAG_W] == cmp_tag);
  wire ram_hit = |hit_vec;
  wire [WAY_W-1:0] use_entry = ram_hit ? hit_entry : (fill_match ? fwd_fill_entry : fwd_last_entry);

  wire hit = cmp_valid_reg && !cmp_range_reg && ram_hit;
  wire hit_fault = (use_entry[WAY_OWNER_LSB+:CW_CTX_W] != cmp_ctx_reg) ||
      (cmp_read_reg && !use_entry[WAY_READ_BIT]) || (cmp_write_reg && !use_entry[WAY_WRITE_BIT]);

  // Join, start or hold a walk
  wire miss = cmp_valid_reg && !cmp_range_reg && !ram_hit && !fill_match && !last_match;
  wire join_now = miss && join_hit && ret_valid && (join_walk == ret_walk);
  wire issue = miss && !join_hit && free_any;
  wire cmp_hold = miss && !join_hit && !free_any;
  wire resolve = cmp_valid_reg && !cmp_hold;
  wire resolve_wait = miss && !join_now;
  wire [WALK_W-1:0] resolve_walk = join_hit ? join_walk : free_walk;
  wire ret_fault = ret_error || !ret_tte[CW_TTE_VALID_BIT] ||
      (ret_tte[CW_TTE_OWNER_LSB+:CW_CTX_W] != cmp_ctx_reg) ||
      (cmp_read_reg && !ret_tte[CW_TTE_READ_BIT]) || (cmp_write_reg && !ret_tte[CW_TTE_WRITE_BIT]);
  reg [CW_FRAME_W-1:0] resolve_frame;
  reg resolve_fault;

  // Resolve the frame or fault
  always @* begin
    if (cmp_range_reg) begin
      resolve_frame = {CW_FRAME_W{1'b0}};
      resolve_fault = 1'b1;
    end else if (join_now) begin
      resolve_frame = ret_tte[CW_TTE_FRAME_LSB+:CW_FRAME_W];
      resolve_fault = ret_fault;
    end else begin
      resolve_frame = use_entry[WAY_FRAME_LSB+:CW_FRAME_W];
      resolve_fault = hit_fault;
    end
  end

  // Share the read port: page clear, fill, sweep, then lookups
  wire fill_want = ret_valid && !ret_error && ret_tte[CW_TTE_VALID_BIT] && !ret_stale;
  wire fill_read = fill_want && !s_inv_valid;
  reg sweep_turn_reg;
  wire sweep_read = sweep_want && !page_read && !fill_read && (sweep_turn_reg || !lk_any);
  wire lookup_port = !page_read && !fill_read && !sweep_read;
  wire lookup_open = rst_n && lookup_port && !cmp_hold;
  wire [CW_TLB_SET_W-1:0] grant_set = grant_page[0+:CW_TLB_SET_W];
  reg [CW_TLB_SET_W-1:0] rd_set;

  assign accept = lookup_open && lk_any;
  assign s_lk_ready = grant & {CLIENTS{lookup_open}};

  always @* begin
    if (page_read) begin
      rd_set = s_inv_page[0+:CW_TLB_SET_W];
    end else if (fill_read) begin
      rd_set = ret_page[0+:CW_TLB_SET_W];
    end else if (sweep_read) begin
      rd_set = sweep_set;
    end else begin
      rd_set = grant_set;
    end
  end

  wire rd_en = page_read || fill_read || sweep_read || (lookup_port && lk_any);

  // Give the sweep every other cycle under load
  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_turn_reg <= 1'b0;
    end else if (sweep_read) begin
      sweep_turn_reg <= 1'b0;
    end else if (sweep_want) begin
      sweep_turn_reg <= 1'b1;
    end
  end

  // Load or hold the compare stage
  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_valid_reg <= 1'b0;
      cmp_held_reg  <= 1'b0;
    end else if (accept) begin
      cmp_valid_reg <= 1'b1;
      cmp_held_reg  <= 1'b0;
    end else if (cmp_hold) begin
      cmp_held_reg <= 1'b1;
    end else begin
      cmp_valid_reg <= 1'b0;
      cmp_held_reg  <= 1'b0;
    end
  end

  // Capture the granted lookup
  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_client_reg <= {CLIENT_W{1'b0}};
      cmp_slot_reg   <= {SLOT_W{1'b0}};
      cmp_page_reg   <= {CW_PAGE_NUM_W{1'b0}};
      cmp_ctx_reg    <= {CW_CTX_W{1'b0}};
      cmp_read_reg   <= 1'b0;
      cmp_write_reg  <= 1'b0;
      cmp_range_reg  <= 1'b0;
      cmp_valid_mask_reg  <= {CW_TLB_WAYS{1'b0}};
    end else if (accept) begin
      cmp_client_reg <= grant_client;
      cmp_slot_reg   <= grant_slot;
      cmp_page_reg   <= grant_page;
      cmp_ctx_reg    <= grant_ctx;
      cmp_read_reg   <= grant_read;
      cmp_write_reg  <= grant_write;
      cmp_range_reg  <= grant_range_fault;
      cmp_valid_mask_reg  <= sample_valid;
    end
  end

  // Return buffers
  // No result is driven in reset.
  wire [CLIENTS-1:0] res_valid;

  assign m_res_valid = res_valid & {CLIENTS{rst_n}};

  generate
    for (gc = 0; gc < CLIENTS; gc = gc + 1) begin : g_client
      cw_tlb_rbuf #(
          .DEPTH(RBUF_DEPTH)
      ) u_rbuf (
          .clk          (clk),
          .rst_n        (rst_n),
          .alloc        (accept && grant[gc]),
          .alloc_ctx    (s_lk_ctx[gc*CW_CTX_W+:CW_CTX_W]),
          .alloc_read   (s_lk_read[gc]),
          .alloc_write  (s_lk_write[gc]),
          .alloc_epoch  (epoch),
          .alloc_slot   (alloc_slot[gc*SLOT_W+:SLOT_W]),
          .space        (space[gc]),
          .resolve      (resolve && (cmp_client_reg == gc)),
          .resolve_slot (cmp_slot_reg),
          .resolve_wait (resolve_wait),
          .resolve_walk (resolve_walk),
          .resolve_frame(resolve_frame),
          .resolve_fault(resolve_fault),
          .ret_valid    (ret_valid),
          .ret_walk     (ret_walk),
          .ret_tte      (ret_tte),
          .ret_error    (ret_error),
          .m_res_valid  (res_valid[gc]),
          .m_res_ready  (m_res_ready[gc]),
          .m_res_frame  (m_res_frame[gc*CW_FRAME_W+:CW_FRAME_W]),
          .m_res_fault  (m_res_fault[gc]),
          .m_res_epoch  (m_res_epoch[gc]),
          .count        (rbuf_count[gc*RBUF_COUNT_W+:RBUF_COUNT_W])
      );
    end
  endgenerate

  // Walks
  wire rd_valid;

  assign m_rd_valid = rd_valid && rst_n;

  cw_tlb_walk u_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .tt_base    (tt_base),
      .join_page  (cmp_page_reg),
      .join_hit   (join_hit),
      .join_walk  (join_walk),
      .free_any   (free_any),
      .free_walk  (free_walk),
      .issue      (issue),
      .issue_page (cmp_page_reg),
      .issue_epoch(epoch),
      .mark_stale (mark_stale),
      .m_rd_valid (rd_valid),
      .m_rd_ready (m_rd_ready),
      .m_rd_addr  (m_rd_addr),
      .m_rd_len   (m_rd_len),
      .m_rd_tag   (m_rd_tag),
      .s_rd_valid (s_rd_valid),
      .s_rd_data  (s_rd_data),
      .s_rd_resp  (s_rd_resp),
      .s_rd_last  (s_rd_last),
      .s_rd_tag   (s_rd_tag),
      .ret_valid  (ret_valid),
      .ret_walk   (ret_walk),
      .ret_page   (ret_page),
      .ret_tte    (ret_tte),
      .ret_error  (ret_error),
      .ret_stale  (ret_stale),
      .ret_epoch  (ret_epoch),
      .busy       (walk_busy)
  );

  // Entry array
  cw_tlb_array u_array (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_en            (rd_en),
      .rd_set           (rd_set),
      .rd_row           (rd_row),
      .sample_set       (grant_set),
      .sample_valid     (sample_valid),
      .fill_read        (fill_read),
      .fill_page        (ret_page),
      .fill_tte         (ret_tte),
      .cancel           (s_inv_valid),
      .page_read        (page_read),
      .page_clear       (s_inv_page),
      .sweep_read       (sweep_read),
      .sweep_set        (sweep_set),
      .sweep_ctx        (sweep_ctx),
      .sweep_cleared    (sweep_cleared),
      .sweep_cleared_set(sweep_cleared_set),
      .clear_all        (clear_all),
      .hit              (hit),
      .hit_set          (cmp_page_reg[0+:CW_TLB_SET_W]),
      .hit_way          (hit_way),
      .fill_write       (fill_write),
      .fill_write_set   (fill_write_set),
      .fwd_fill         (fwd_fill),
      .fwd_fill_page    (fwd_fill_page),
      .fwd_fill_entry   (fwd_fill_entry),
      .fwd_last         (fwd_last),
      .fwd_last_set     (fwd_last_set),
      .fwd_last_entry   (fwd_last_entry)
  );

  // Invalidation and epochs
  wire done;

  assign inv_done = done && rst_n;

  cw_tlb_inv u_inv (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_inv_valid       (s_inv_valid),
      .s_inv_kind        (s_inv_kind),
      .s_inv_ctx         (s_inv_ctx),
      .inv_busy          (inv_busy),
      .inv_done          (done),
      .page_read         (page_read),
      .clear_all         (clear_all),
      .mark_stale        (mark_stale),
      .sweep_want        (sweep_want),
      .sweep_set         (sweep_set),
      .sweep_ctx         (sweep_ctx),
      .sweep_read        (sweep_read),
      .sweep_cleared     (sweep_cleared),
      .sweep_cleared_set (sweep_cleared_set),
      .epoch             (epoch),
      .old_epoch         (old_epoch),
      .lookup_charge     (accept),
      .walk_charge       (issue),
      .walk_release      (ret_valid),
      .walk_release_epoch(ret_epoch),
      .s_rel_valid       (s_rel_valid),
      .s_rel_epoch       (s_rel_epoch),
      .count0            (count0),
      .count1            (count1)
  );

  // Observed only by the bound checker.
  wire unused_ok = &{1'b0, old_epoch, count0, count1, walk_busy, fill_write, fill_write_set, rbuf_count};

endmodule
