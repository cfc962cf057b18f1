// Translation unit checker

module cw_tlb_chk (
    clk,
    rst_n,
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
    s_rd_tag,
    s_inv_valid,
    inv_busy,
    inv_done,
    epoch,
    old_epoch,
    count0,
    count1,
    walk_issue,
    ret_valid,
    ret_walk,
    ret_stale,
    ret_epoch,
    fill_read,
    fill_write,
    walk_busy,
    rbuf_count
);

  `include "cw_rma_defs.vh"

  localparam integer CLIENTS = CW_TLB_CLIENTS;
  localparam integer RBUF_DEPTH = 8;
  localparam integer RBUF_COUNT_W = $clog2(RBUF_DEPTH + 1);
  localparam integer WALK_W = $clog2(CW_TLB_WALKS);
  localparam integer CHARGE_W = 16;

  input logic clk;
  input logic rst_n;

  input logic [CW_TT_SIZE_W-1:0] tt_size;
  input logic [CLIENTS-1:0] s_lk_valid;
  input logic [CLIENTS-1:0] s_lk_ready;
  input logic [CLIENTS*CW_PAGE_NUM_W-1:0] s_lk_page;
  input logic [CLIENTS*CW_CTX_W-1:0] s_lk_ctx;
  input logic [CLIENTS-1:0] s_lk_read;
  input logic [CLIENTS-1:0] s_lk_write;
  input logic [CLIENTS-1:0] m_res_valid;
  input logic [CLIENTS-1:0] m_res_ready;
  input logic [CLIENTS*CW_FRAME_W-1:0] m_res_frame;
  input logic [CLIENTS-1:0] m_res_fault;
  input logic [CLIENTS-1:0] m_res_epoch;
  input logic [CLIENTS-1:0] s_rel_valid;
  input logic [CLIENTS-1:0] s_rel_epoch;

  input logic m_rd_valid;
  input logic m_rd_ready;
  input logic [CW_ADDR_W-1:0] m_rd_addr;
  input logic [CW_AXI_LEN_W-1:0] m_rd_len;
  input logic [CW_RD_TAG_W-1:0] m_rd_tag;
  input logic s_rd_valid;
  input logic [CW_RD_TAG_W-1:0] s_rd_tag;

  input logic s_inv_valid;
  input logic inv_busy;
  input logic inv_done;

  input logic epoch;
  input logic old_epoch;
  input logic [CHARGE_W-1:0] count0;
  input logic [CHARGE_W-1:0] count1;
  input logic walk_issue;
  input logic ret_valid;
  input logic [WALK_W-1:0] ret_walk;
  input logic ret_stale;
  input logic ret_epoch;
  input logic fill_read;
  input logic fill_write;
  input logic [CW_TLB_WALKS-1:0] walk_busy;
  input logic [CLIENTS*RBUF_COUNT_W-1:0] rbuf_count;

  localparam int Clients = CW_TLB_CLIENTS;
  localparam int Walks = CW_TLB_WALKS;
  localparam int RbufDepth = RBUF_DEPTH;
  localparam int PageW = CW_PAGE_NUM_W;
  localparam int FrameW = CW_FRAME_W;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Hold table reads until accepted
  a_rd_hold :
  assert property (m_rd_valid && !m_rd_ready |=> m_rd_valid && $stable(
      {m_rd_addr, m_rd_len, m_rd_tag}
  ));
  a_rd_shape :
  assert property (m_rd_valid |-> m_rd_len == 8'd0 && m_rd_addr[$clog2(
      CW_STRB_W
  )-1:0] == '0 && m_rd_tag < CW_RD_TAG_W'(Walks));

  // Hold lookups and results until taken
  for (genvar c = 0; c < Clients; c++) begin : g_client
    a_lk_hold :
    assert property (s_lk_valid[c] && !s_lk_ready[c] |=> s_lk_valid[c] && $stable(
        {s_lk_page[c*PageW+:PageW], s_lk_ctx[c*8+:8], s_lk_read[c], s_lk_write[c]}
    ));
    a_res_hold :
    assert property (m_res_valid[c] && !m_res_ready[c] |=> m_res_valid[c] && $stable(
        {m_res_frame[c*FrameW+:FrameW], m_res_fault[c], m_res_epoch[c]}
    ));
    a_rbuf_bound :
    assert property (rbuf_count[c*RBUF_COUNT_W+:RBUF_COUNT_W] <= RBUF_COUNT_W'(RbufDepth));
    a_ready_space :
    assert property (s_lk_ready[c] |->
                     rbuf_count[c*RBUF_COUNT_W+:RBUF_COUNT_W] < RBUF_COUNT_W'(RbufDepth));
  end

  // Take and drive nothing in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_quiet : assert (s_lk_ready == '0 && m_res_valid == '0 && !m_rd_valid && !inv_done);
    end
  end

  // One invalidation at a time, completion as a pulse
  a_inv_single :
  assert property (s_inv_valid |-> !inv_busy);
  a_done_pulse :
  assert property (inv_done |=> !inv_done);
  a_done_idle :
  assert property (inv_done |-> !inv_busy);
  a_busy_after_command :
  assert property (s_inv_valid |=> inv_busy || inv_done);

  // Fill only from walks that were not stale and not in a command cycle
  a_fill_fresh :
  assert property (fill_read |-> ret_valid && !ret_stale && !s_inv_valid);
  a_fill_cancel :
  assert property (fill_write |-> !s_inv_valid);

  // Shadow state
  typedef struct packed {
    logic epoch;
    logic range_fault;
  } pending_t;

  pending_t pending[Clients][$];
  int charge[2];
  logic [Walks-1:0] rd_open;
  logic [Walks-1:0] shadow_stale;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < Clients; c++) pending[c].delete();
      charge[0] <= 0;
      charge[1] <= 0;
      rd_open <= '0;
      shadow_stale <= '0;
    end else begin
      // Results leave in request order with the epoch charged at the handshake
      for (int c = 0; c < Clients; c++) begin
        if (m_res_valid[c] && m_res_ready[c]) begin
          a_res_owed : assert (pending[c].size() != 0);
          if (pending[c].size() != 0) begin
            a_res_epoch : assert (m_res_epoch[c] == pending[c][0].epoch);
            if (pending[c][0].range_fault) begin
              a_res_range : assert (m_res_fault[c]);
            end
            void'(pending[c].pop_front());
          end
        end
        if (s_lk_valid[c] && s_lk_ready[c]) begin
          pending[c].push_back(
              '{epoch: epoch,
              range_fault: s_lk_page[c*PageW+:PageW] >= {{(PageW - CW_TT_SIZE_W) {1'b0}}, tt_size}
              });
        end
      end

      // Charges per epoch, never released below zero
      begin
        int next_charge[2];
        next_charge[0] = charge[0];
        next_charge[1] = charge[1];
        if (|(s_lk_valid & s_lk_ready)) next_charge[epoch] += 1;
        if (walk_issue) next_charge[epoch] += 1;
        if (ret_valid) next_charge[ret_epoch] -= 1;
        for (int c = 0; c < Clients; c++) begin
          if (s_rel_valid[c]) next_charge[s_rel_epoch[c]] -= 1;
        end
        a_charge_positive : assert (next_charge[0] >= 0 && next_charge[1] >= 0);
        charge[0] <= next_charge[0];
        charge[1] <= next_charge[1];
      end
      a_count_match : assert (int'(count0) == charge[0] && int'(count1) == charge[1]);

      // Completion only once the old epoch holds nothing
      if (inv_done) begin
        a_done_drained : assert (charge[old_epoch] == 0);
      end

      // At most one read per walk and never more than the walk count
      a_walk_bound : assert ($countones(rd_open) <= Walks);
      if (m_rd_valid && m_rd_ready) begin
        a_rd_walk_busy : assert (walk_busy[m_rd_tag[WALK_W-1:0]]);
        a_rd_once : assert (!rd_open[m_rd_tag[WALK_W-1:0]]);
      end
      if (s_rd_valid) begin
        a_rd_expected :
        assert (rd_open[s_rd_tag[WALK_W-1:0]] && s_rd_tag[CW_RD_TAG_W-1:WALK_W] == '0);
      end
      for (int w = 0; w < Walks; w++) begin
        if (s_rd_valid && s_rd_tag[WALK_W-1:0] == WALK_W'(w)) rd_open[w] <= 1'b0;
        else if (m_rd_valid && m_rd_ready && m_rd_tag[WALK_W-1:0] == WALK_W'(w)) rd_open[w] <= 1'b1;
      end

      // Track staleness apart from the design
      for (int w = 0; w < Walks; w++) begin
        if (!walk_busy[w]) begin
          shadow_stale[w] <= 1'b0;
        end else if (s_inv_valid && walk_busy[w]) begin
          shadow_stale[w] <= 1'b1;
        end
      end
      if (ret_valid) begin
        a_stale_match : assert (ret_stale == shadow_stale[ret_walk]);
        if (shadow_stale[ret_walk] || s_inv_valid) begin
          a_no_stale_fill : assert (!fill_read);
        end
      end
    end
  end

endmodule

bind cw_tlb cw_tlb_chk u_cw_tlb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .tt_size    (tt_size),
    .s_lk_valid (s_lk_valid),
    .s_lk_ready (s_lk_ready),
    .s_lk_page  (s_lk_page),
    .s_lk_ctx   (s_lk_ctx),
    .s_lk_read  (s_lk_read),
    .s_lk_write (s_lk_write),
    .m_res_valid(m_res_valid),
    .m_res_ready(m_res_ready),
    .m_res_frame(m_res_frame),
    .m_res_fault(m_res_fault),
    .m_res_epoch(m_res_epoch),
    .s_rel_valid(s_rel_valid),
    .s_rel_epoch(s_rel_epoch),
    .m_rd_valid (m_rd_valid),
    .m_rd_ready (m_rd_ready),
    .m_rd_addr  (m_rd_addr),
    .m_rd_len   (m_rd_len),
    .m_rd_tag   (m_rd_tag),
    .s_rd_valid (s_rd_valid),
    .s_rd_tag   (s_rd_tag),
    .s_inv_valid(s_inv_valid),
    .inv_busy   (inv_busy),
    .inv_done   (inv_done),
    .epoch      (epoch),
    .old_epoch  (old_epoch),
    .count0     (count0),
    .count1     (count1),
    .walk_issue (issue),
    .ret_valid  (ret_valid),
    .ret_walk   (ret_walk),
    .ret_stale  (ret_stale),
    .ret_epoch  (ret_epoch),
    .fill_read  (fill_read),
    .fill_write (fill_write),
    .walk_busy  (walk_busy),
    .rbuf_count (rbuf_count)
);
