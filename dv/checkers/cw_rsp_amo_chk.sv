// Responder atomic engine checker

module cw_rsp_amo_chk (
    clk,
    rst_n,
    s_amo_valid,
    s_amo_ready,
    s_amo_hdr,
    s_amo_data,
    m_rd_valid,
    m_rd_ready,
    m_rd_addr,
    m_rd_entry,
    s_rd_valid,
    s_rd_entry,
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
    m_pkt_valid,
    m_pkt_ready,
    m_pkt_data,
    m_pkt_head,
    m_pkt_tail,
    cw_awvalid,
    cw_awaddr,
    cw_awlen,
    cw_awslot,
    cw_awblock,
    cw_awfire,
    cw_bvalid,
    cw_bid,
    insert,
    insert_entry,
    insert_beat,
    entry_live,
    entry_word,
    entry_wait,
    write_queue_push,
    write_queue_ready,
    pick_load,
    pick_entry,
    in_xlat,
    m_rec_ntf,
    m_rec_ctx,
    m_rec_irq,
    m_rec_entry,
    m_rec_inb,
    rel_count
);

  `include "cw_rma_defs.vh"

  localparam integer WORD_W = CW_ADDR_W - CW_HAZ_WORD_LSB;
  localparam integer BEAT_LSB = $clog2(CW_STRB_W);
  localparam integer BEAT_ADDR_W = CW_ADDR_W - BEAT_LSB;
  localparam integer LANE_W = BEAT_LSB - CW_HAZ_WORD_LSB;
  localparam integer REMOVES_MAX = 2;
  localparam integer RELEASE_COUNT_W = $clog2(REMOVES_MAX + 1);

  input logic clk;
  input logic rst_n;

  input logic s_amo_valid;
  input logic s_amo_ready;
  input logic [CW_BEAT_W-1:0] s_amo_hdr;
  input logic [CW_BEAT_W-1:0] s_amo_data;

  input logic m_rd_valid;
  input logic m_rd_ready;
  input logic [CW_ADDR_W-1:0] m_rd_addr;
  input logic [CW_HAZ_INDEX_W-1:0] m_rd_entry;
  input logic s_rd_valid;
  input logic [CW_HAZ_INDEX_W-1:0] s_rd_entry;

  input logic m_wr_awvalid;
  input logic m_wr_awready;
  input logic [CW_ADDR_W-1:0] m_wr_awaddr;
  input logic [CW_AXI_LEN_W-1:0] m_wr_awlen;
  input logic [CW_WR_SUB_ID_W-1:0] m_wr_awid;
  input logic m_wr_wvalid;
  input logic m_wr_wready;
  input logic [CW_BEAT_W-1:0] m_wr_wdata;
  input logic [CW_STRB_W-1:0] m_wr_wstrb;
  input logic m_wr_wlast;
  input logic s_wr_bvalid;
  input logic [CW_WR_SUB_ID_W-1:0] s_wr_bid;

  input logic m_pkt_valid;
  input logic m_pkt_ready;
  input logic [CW_BEAT_W-1:0] m_pkt_data;
  input logic m_pkt_head;
  input logic m_pkt_tail;

  input logic [CW_RSP_CMP_CLIENTS-1:0] cw_awvalid;
  input logic [CW_RSP_CMP_CLIENTS*CW_ADDR_W-1:0] cw_awaddr;
  input logic [CW_RSP_CMP_CLIENTS*CW_AXI_LEN_W-1:0] cw_awlen;
  input logic [CW_WR_SUB_ID_W-1:0] cw_awslot;
  input logic [CW_RSP_CMP_CLIENTS-1:0] cw_awblock;
  input logic [CW_RSP_CMP_CLIENTS-1:0] cw_awfire;
  input logic [CW_RSP_CMP_CLIENTS-1:0] cw_bvalid;
  input logic [CW_WR_SUB_ID_W-1:0] cw_bid;

  input logic insert;
  input logic [CW_HAZ_INDEX_W-1:0] insert_entry;
  input logic [BEAT_ADDR_W-1:0] insert_beat;
  input logic [CW_HAZ_ENTRIES-1:0] entry_live;
  input logic [CW_HAZ_ENTRIES*WORD_W-1:0] entry_word;
  input logic [CW_HAZ_ENTRIES-1:0] entry_wait;
  input logic write_queue_push;
  input logic write_queue_ready;
  input logic pick_load;
  input logic [CW_HAZ_INDEX_W-1:0] pick_entry;

  input logic in_xlat;
  input logic m_rec_ntf;
  input logic [CW_CTX_W-1:0] m_rec_ctx;
  input logic m_rec_irq;
  input logic [CW_NE_W-1:0] m_rec_entry;
  input logic m_rec_inb;
  input logic [2*RELEASE_COUNT_W-1:0] rel_count;

  localparam int ENTRIES = CW_HAZ_ENTRIES;
  localparam logic [CW_PKT_TYPE_W-1:0] PKT_AMO_RSP = CW_PKT_AMO_RSP;
  localparam logic [CW_PKT_TYPE_W-1:0] PKT_NACK = CW_PKT_NACK;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Hold requests and payload until accepted
  a_amo_hold :
  assert property (s_amo_valid && !s_amo_ready |=> s_amo_valid && $stable(
      s_amo_hdr
  ) && $stable(
      s_amo_data
  ));
  a_rd_hold :
  assert property (m_rd_valid && !m_rd_ready |=> m_rd_valid && $stable(
      m_rd_addr
  ) && $stable(
      m_rd_entry
  ));
  a_aw_hold :
  assert property (m_wr_awvalid && !m_wr_awready |=> m_wr_awvalid && $stable(
      m_wr_awaddr
  ) && $stable(
      m_wr_awlen
  ) && $stable(
      m_wr_awid
  ));
  a_w_hold :
  assert property (m_wr_wvalid && !m_wr_wready |=> m_wr_wvalid && $stable(
      m_wr_wdata
  ) && $stable(
      m_wr_wstrb
  ) && $stable(
      m_wr_wlast
  ));
  a_pkt_hold :
  assert property (m_pkt_valid && !m_pkt_ready |=> m_pkt_valid && $stable(
      m_pkt_data
  ) && $stable(
      m_pkt_head
  ) && $stable(
      m_pkt_tail
  ));

  // Shape the accesses and packets
  a_rd_aligned :
  assert property (m_rd_valid |-> m_rd_addr[BEAT_LSB-1:0] == '0);
  a_aw_single :
  assert property (m_wr_awvalid |-> m_wr_awlen == 8'd0 && m_wr_awaddr[BEAT_LSB-1:0] == '0 &&
                   m_wr_awid[CW_WR_SUB_ID_W-1] == 1'b0);
  function automatic logic strobe_ok(input logic [CW_STRB_W-1:0] strobe);
    strobe_ok = 1'b0;
    for (int k = 0; k < 8; k++) if (strobe == 32'hf << (4 * k)) strobe_ok = 1'b1;
    for (int k = 0; k < 4; k++) if (strobe == 32'hff << (8 * k)) strobe_ok = 1'b1;
  endfunction

  a_w_single :
  assert property (m_wr_wvalid |-> m_wr_wlast && strobe_ok(m_wr_wstrb));
  a_b_sub_id :
  assert property (s_wr_bvalid |-> s_wr_bid[CW_WR_SUB_ID_W-1] == 1'b0);
  a_pkt_shape :
  assert property (m_pkt_valid |-> m_pkt_head != m_pkt_tail);
  a_pkt_second :
  assert property (m_pkt_valid && m_pkt_ready && m_pkt_head |=> m_pkt_valid && m_pkt_tail);
  a_pkt_type :
  assert property (m_pkt_valid && m_pkt_head |->
                   m_pkt_data[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] == PKT_AMO_RSP ||
                   m_pkt_data[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] == PKT_NACK);
  // Keep the write queue from overflowing
  a_write_queue_room :
  assert property (write_queue_push |-> write_queue_ready);

  // Hold completer AWs that the gate blocks
  a_gate_valid :
  assert property (cw_awfire[0] |-> cw_awvalid[0]);
  a_gate_valid_rsp :
  assert property (cw_awfire[1] |-> cw_awvalid[1]);
  a_gate_fire :
  assert property (cw_awfire[0] |-> !cw_awblock[0]);
  a_gate_fire_rsp :
  assert property (cw_awfire[1] |-> !cw_awblock[1]);
  a_gate_aw_hold :
  assert property (cw_awvalid[0] && !cw_awfire[0] |=> cw_awvalid[0] && $stable(
      cw_awaddr[0+:CW_ADDR_W]
  ) && $stable(
      cw_awlen[0+:CW_AXI_LEN_W]
  ));
  a_gate_aw_hold_rsp :
  assert property (cw_awvalid[1] && !cw_awfire[1] |=> cw_awvalid[1] && $stable(
      cw_awaddr[CW_ADDR_W+:CW_ADDR_W]
  ) && $stable(
      cw_awlen[CW_AXI_LEN_W+:CW_AXI_LEN_W]
  ) && $stable(
      cw_awslot
  ));

  // Never block an AW again once it has passed the check
  logic [1:0] gate_passed;
  wire  [1:0] gate_pass = cw_awvalid & ~gate_passed & ~cw_awblock;

  always @(posedge clk) begin
    if (!rst_n) begin
      gate_passed <= '0;
    end else begin
      gate_passed <= (gate_passed | gate_pass) & ~cw_awfire;
    end
  end

  a_gate_passed :
  assert property (gate_passed[0] |-> cw_awvalid[0] && !cw_awblock[0]);
  a_gate_passed_rsp :
  assert property (gate_passed[1] |-> cw_awvalid[1] && !cw_awblock[1]);

  // Read only after the completer writes the entry waits for
  a_read_clear :
  assert property (m_rd_valid && m_rd_ready |-> !entry_wait[m_rd_entry]);

  // Take nothing in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_ready : assert (!s_amo_ready);
    end
  end

  // Track shadow state
  logic [ENTRIES-1:0] busy;
  logic [ENTRIES-1:0] read_out;
  logic [ENTRIES-1:0] read_back;
  logic [ENTRIES-1:0] write_out;
  longint cycle;
  longint req_pass;
  longint req_b;
  longint req_owed[ENTRIES];
  longint insert_cycle[ENTRIES];
  logic [CW_CMPRSP_WSLOTS-1:0] rsp_live;
  longint rsp_pass_cycle[CW_CMPRSP_WSLOTS];

  function automatic logic covers(input logic [BEAT_ADDR_W-1:0] first,
                                  input logic [CW_AXI_LEN_W-1:0] len,
                                  input logic [BEAT_ADDR_W-1:0] beat);
    covers = 1'b0;
    for (int k = 0; k <= int'(len); k++) begin
      if (first + BEAT_ADDR_W'(k) == beat) covers = 1'b1;
    end
  endfunction

  wire rd_fire = m_rd_valid && m_rd_ready;
  wire aw_fire = m_wr_awvalid && m_wr_awready;

  // Request-lane writes passed, this cycle's included
  longint req_passed;
  assign req_passed = req_pass + (gate_pass[0] ? 1 : 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
      read_out <= '0;
      read_back <= '0;
      write_out <= '0;
      cycle <= 0;
      req_pass <= 0;
      req_b <= 0;
      rsp_live <= '0;
      for (int i = 0; i < ENTRIES; i++) begin
        req_owed[i] <= 0;
        insert_cycle[i] <= 0;
      end
      for (int k = 0; k < CW_CMPRSP_WSLOTS; k++) begin
        rsp_pass_cycle[k] <= 0;
      end
    end else begin
      // Keep words unique in the table
      for (int i = 0; i < ENTRIES; i++) begin
        for (int j = i + 1; j < ENTRIES; j++) begin
          a_word_unique :
          assert (!(entry_live[i] && entry_live[j] &&
                    entry_word[i*WORD_W+:WORD_W] == entry_word[j*WORD_W+:WORD_W]));
        end
        a_live_busy : assert (!entry_live[i] || busy[i]);
      end

      // Insert only into a free entry, never more than the table holds
      if (insert) begin
        a_insert_free : assert (!busy[insert_entry]);
      end
      a_table_size : assert ($countones(busy) <= ENTRIES);

      // Count completer writes from their pass to their B. Request-lane B
      // responses share one ID and return in pass order.
      cycle <= cycle + 1;
      req_pass <= req_passed;
      req_b <= req_b + (cw_bvalid[0] ? 1 : 0);
      if (cw_bvalid[0]) begin
        a_req_b_owed : assert (req_passed > req_b);
      end
      if (cw_bvalid[1]) begin
        a_rsp_b_owed : assert (rsp_live[cw_bid]);
      end
      if (gate_pass[1]) begin
        a_rsp_slot_free : assert (!rsp_live[cw_awslot] || (cw_bvalid[1] && cw_bid == cw_awslot));
      end
      for (int k = 0; k < CW_CMPRSP_WSLOTS; k++) begin
        if (gate_pass[1] && cw_awslot == CW_WR_SUB_ID_W'(k)) begin
          rsp_live[k] <= 1'b1;
          rsp_pass_cycle[k] <= cycle;
        end else if (cw_bvalid[1] && cw_bid == CW_WR_SUB_ID_W'(k)) begin
          rsp_live[k] <= 1'b0;
        end
      end

      // Pass no AW that covers a live word or the word inserted in its cycle
      for (int lane = 0; lane < 2; lane++) begin
        if (gate_pass[lane]) begin
          for (int i = 0; i < ENTRIES; i++) begin
            a_gate_cover :
            assert (!(entry_live[i] && covers(
                cw_awaddr[lane*CW_ADDR_W+BEAT_LSB+:BEAT_ADDR_W],
                cw_awlen[lane*CW_AXI_LEN_W+:CW_AXI_LEN_W],
                entry_word[i*WORD_W+LANE_W+:BEAT_ADDR_W]
            )));
          end
          a_gate_cover_insert :
          assert (!(insert && covers(
              cw_awaddr[lane*CW_ADDR_W+BEAT_LSB+:BEAT_ADDR_W],
              cw_awlen[lane*CW_AXI_LEN_W+:CW_AXI_LEN_W],
              insert_beat
          )));
        end

        // A write that issues over a live word is one that word's atomic waits for
        if (cw_awfire[lane]) begin
          for (int i = 0; i < ENTRIES; i++) begin
            if (entry_live[i] && covers(
                    cw_awaddr[lane*CW_ADDR_W+BEAT_LSB+:BEAT_ADDR_W],
                    cw_awlen[lane*CW_AXI_LEN_W+:CW_AXI_LEN_W],
                    entry_word[i*WORD_W+LANE_W+:BEAT_ADDR_W]
                )) begin
              a_gate_issue_waited : assert (entry_wait[i] && !read_out[i] && !read_back[i]);
            end
          end
        end
      end

      // Read only after the B of every write that passed by the insert cycle
      if (rd_fire) begin
        a_read_live : assert (entry_live[m_rd_entry] && busy[m_rd_entry]);
        a_read_once : assert (!read_out[m_rd_entry] && !read_back[m_rd_entry]);
        a_read_req_drained : assert (req_b >= req_owed[m_rd_entry]);
        for (int k = 0; k < CW_CMPRSP_WSLOTS; k++) begin
          a_read_rsp_drained :
          assert (!(rsp_live[k] && rsp_pass_cycle[k] <= insert_cycle[m_rd_entry]));
        end
      end
      if (s_rd_valid) begin
        a_read_owed : assert (read_out[s_rd_entry] || (rd_fire && m_rd_entry == s_rd_entry));
      end

      // One write per entry, after its read
      if (aw_fire) begin
        a_write_read : assert (read_back[m_wr_awid[CW_HAZ_INDEX_W-1:0]]);
        a_write_once : assert (!write_out[m_wr_awid[CW_HAZ_INDEX_W-1:0]]);
        a_write_live : assert (entry_live[m_wr_awid[CW_HAZ_INDEX_W-1:0]]);
      end
      if (s_wr_bvalid) begin
        a_b_owed : assert (write_out[s_wr_bid[CW_HAZ_INDEX_W-1:0]]);
      end

      // Reply only after the read and the B
      if (pick_load) begin
        a_reply_read : assert (read_back[pick_entry]);
        a_reply_b : assert (!write_out[pick_entry]);
        a_reply_left : assert (!entry_live[pick_entry]);
      end

      for (int i = 0; i < ENTRIES; i++) begin
        if (insert && insert_entry == CW_HAZ_INDEX_W'(i)) begin
          busy[i] <= 1'b1;
          read_back[i] <= 1'b0;
          req_owed[i] <= req_passed;
          insert_cycle[i] <= cycle;
        end else if (pick_load && pick_entry == CW_HAZ_INDEX_W'(i)) begin
          busy[i] <= 1'b0;
        end
        if (rd_fire && m_rd_entry == CW_HAZ_INDEX_W'(i)) begin
          read_out[i] <= 1'b1;
        end else if (s_rd_valid && s_rd_entry == CW_HAZ_INDEX_W'(i)) begin
          read_out[i]  <= 1'b0;
          read_back[i] <= 1'b1;
        end
        if (aw_fire && m_wr_awid[CW_HAZ_INDEX_W-1:0] == CW_HAZ_INDEX_W'(i)) begin
          write_out[i] <= 1'b1;
        end else if (s_wr_bvalid && s_wr_bid[CW_HAZ_INDEX_W-1:0] == CW_HAZ_INDEX_W'(i)) begin
          write_out[i] <= 1'b0;
        end
      end
    end
  end

  // The operation record stays with its packet
  rec_stable :
  assert property (m_pkt_valid && !m_pkt_ready |=> $stable(
      {m_rec_ntf, m_rec_ctx, m_rec_irq, m_rec_entry, m_rec_inb}
  ));

  rec_ntf_on_response :
  assert property (m_pkt_valid && m_pkt_head && m_rec_ntf |->
                   m_pkt_data[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] == CW_PKT_AMO_RSP);

  rec_ntf_target :
  assert property (m_pkt_valid && m_pkt_head && m_rec_ntf |->
                   m_rec_entry[CW_NE_DATA_LSB+:CW_ADDR_W] ==
                   m_pkt_data[CW_HDR_DST_ADDR_LSB+:CW_ADDR_W] &&
                   m_rec_entry[CW_NE_KIND_LSB+:CW_NE_KIND_W] == CW_NE_KIND_RSP);

  // Report inserts in the cycle of a completer B
  int b_cycle_inserts;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_cycle_inserts <= 0;
    end else if (insert && cw_bvalid != '0) begin
      b_cycle_inserts <= b_cycle_inserts + 1;
      $display("GATE_B_INSERT %m entry %0d: request-lane B %0d (%0d writes outstanding), response-lane B %0d (slot %0d)",
               insert_entry, cw_bvalid[0], req_passed - req_b,
               cw_bvalid[1], cw_bid);
    end
  end

  final $display("GATE_B_INSERTS %m %0d", b_cycle_inserts);

  // Every translated atomic releases once, after it leaves the table
  int held;
  int released;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 0;
      released <= 0;
    end else begin
      held <= held + int'(insert && in_xlat);
      released <= released + int'(rel_count[0+:RELEASE_COUNT_W]) +
          int'(rel_count[RELEASE_COUNT_W+:RELEASE_COUNT_W]);
    end
  end

  release_bounded :
  assert property (released <= held);

  release_complete :
  assert property (entry_live == '0 |-> released == held);

endmodule

bind cw_rsp_amo cw_rsp_amo_chk u_cw_rsp_amo_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_amo_valid (s_amo_valid),
    .s_amo_ready (s_amo_ready),
    .s_amo_hdr   (s_amo_hdr),
    .s_amo_data  (s_amo_data),
    .m_rd_valid  (m_rd_valid),
    .m_rd_ready  (m_rd_ready),
    .m_rd_addr   (m_rd_addr),
    .m_rd_entry  (m_rd_entry),
    .s_rd_valid  (s_rd_valid),
    .s_rd_entry  (s_rd_entry),
    .m_wr_awvalid(m_wr_awvalid),
    .m_wr_awready(m_wr_awready),
    .m_wr_awaddr (m_wr_awaddr),
    .m_wr_awlen  (m_wr_awlen),
    .m_wr_awid   (m_wr_awid),
    .m_wr_wvalid (m_wr_wvalid),
    .m_wr_wready (m_wr_wready),
    .m_wr_wdata  (m_wr_wdata),
    .m_wr_wstrb  (m_wr_wstrb),
    .m_wr_wlast  (m_wr_wlast),
    .s_wr_bvalid (s_wr_bvalid),
    .s_wr_bid    (s_wr_bid),
    .m_pkt_valid (m_pkt_valid),
    .m_pkt_ready (m_pkt_ready),
    .m_pkt_data  (m_pkt_data),
    .m_pkt_head  (m_pkt_head),
    .m_pkt_tail  (m_pkt_tail),
    .cw_awvalid  (cw_awvalid),
    .cw_awaddr   (cw_awaddr),
    .cw_awlen    (cw_awlen),
    .cw_awslot   (cw_awslot),
    .cw_awblock  (cw_awblock),
    .cw_awfire   (cw_awfire),
    .cw_bvalid   (cw_bvalid),
    .cw_bid      (cw_bid),
    .insert      (insert),
    .insert_entry(free_entry),
    .insert_beat (in_addr[CW_ADDR_W-1:BEAT_LSB]),
    .entry_live  (entry_live),
    .entry_word  (entry_word),
    .entry_wait  (entry_wait),
    .write_queue_push(write_queue_push),
    .write_queue_ready(write_queue_ready),
    .pick_load   (pick_load),
    .pick_entry  (pick_entry_reg),
    .in_xlat     (in_xlat_reg),
    .m_rec_ntf   (m_rec_ntf),
    .m_rec_ctx   (m_rec_ctx),
    .m_rec_irq   (m_rec_irq),
    .m_rec_entry (m_rec_entry),
    .m_rec_inb   (m_rec_inb),
    .rel_count   (rel_count)
);
