// Walk read slave model

module cw_tlb_mem
  import cw_tlb_tb_pkg::*;
  import cw_tlb_ref_pkg::*;
(
    input wire clk,
    input wire rst_n,

    input  wire                     rd_valid,
    output logic                    rd_ready,
    input  wire  [   CW_ADDR_W-1:0] rd_addr,
    input  wire  [CW_AXI_LEN_W-1:0] rd_len,
    input  wire  [ CW_RD_TAG_W-1:0] rd_tag,

    output logic                   beat_valid,
    output logic [  CW_BEAT_W-1:0] beat_data,
    output logic [            1:0] beat_resp,
    output logic                   beat_last,
    output logic [CW_RD_TAG_W-1:0] beat_tag
);

  typedef struct {
    logic [CW_RD_TAG_W-1:0] tag;
    logic [CW_BEAT_W-1:0]   data;
    logic [1:0]             resp;
    longint                 due;
    page_t                  pages[4];
    longint                 oldest[4];
  } read_t;

  read_t                                          reads             [             $];
  bit                                             tag_busy          [1<<CW_RD_TAG_W];
  int                                             reset_edges = 0;
  bit                                             reset_flagged = 0;
  bit                                             stalled = 0;
  logic  [CW_ADDR_W+CW_AXI_LEN_W+CW_RD_TAG_W-1:0] stalled_request;

  function automatic void flush();
    reads.delete();
    foreach (tag_busy[i]) tag_busy[i] = 0;
    reads_outstanding = 0;
  endfunction

  // Pick the read that returns next
  function automatic int pick_read();
    int due[$];
    foreach (reads[i]) if (reads[i].due <= cycle_count) due.push_back(i);
    if (due.size() == 0) return -1;
    return mem_reorder ? due[$urandom%due.size()] : due[0];
  endfunction

  // A walk read for a resident page is an error unless a lookup from before the fill waits for it
  function automatic void check_resident(input logic [CW_ADDR_W-1:0] address, inout read_t r);
    for (int j = 0; j < 4; j++) begin
      logic [CW_ADDR_W-1:0] offset;
      offset = {address[CW_ADDR_W-1:5], 5'd0} + CW_ADDR_W'(8 * j) - model.base;
      r.pages[j] = page_t'(offset[CW_ADDR_W-1:3]);
      r.oldest[j] = oldest_waiting(r.pages[j]);
      if (!solo_page.exists(r.pages[j]) || !resident_from.exists(r.pages[j])) continue;
      if (r.oldest[j] >= resident_from[r.pages[j]])
        report_error($sformatf(
                     "walk read of page 0x%09h, which was filled at %0d and must hit",
                     r.pages[j],
                     resident_from[r.pages[j]]
                     ));
    end
  endfunction

  // Mark a page that is alone in its set as resident after a clean walk. Fills while an
  // invalidation runs are skipped, because a sweep may still clear them.
  function automatic void note_fill(input read_t r);
    if (inv_in_progress) return;
    for (int j = 0; j < 4; j++) begin
      bit fresh_walk;
      bit valid_entry;
      fresh_walk  = r.oldest[j] > last_command_cycle;
      valid_entry = r.data[CW_TTE_W*j+CW_TTE_VALID_BIT];
      if (!solo_page.exists(r.pages[j]) || !model.in_range(r.pages[j])) continue;
      if (fresh_walk && valid_entry && !resident_from.exists(r.pages[j]))
        resident_from[r.pages[j]] = cycle_count + 4;
    end
  endfunction

  always @(posedge clk) begin
    reset_edges = rst_n ? 0 : reset_edges + 1;
    if (!rst_n) begin
      flush();
      resident_from.delete();
      stalled = 0;
      rd_ready   <= 1'b0;
      beat_valid <= 1'b0;
      beat_last  <= 1'b0;
      if (reset_edges > 1 && rd_valid !== 1'b0 && !reset_flagged) begin
        report_error("m_rd_valid during reset");
        reset_flagged = 1;
      end
    end else begin
      int index;
      reset_flagged = 0;

      // Check a stalled request is held
      if (stalled && !rd_valid) report_error("walk read withdrawn before it was accepted");
      if (stalled && rd_valid && {rd_addr, rd_len, rd_tag} !== stalled_request)
        report_error("walk read changed while stalled");
      stalled = rd_valid && !rd_ready;
      stalled_request = {rd_addr, rd_len, rd_tag};

      // Accept a walk read and take the table as it is now
      if (rd_valid && rd_ready) begin
        read_t r;
        longint unsigned beat_index;
        last_progress = cycle_count;
        beat_index = longint'(rd_addr[CW_ADDR_W-1:5]);
        if (rd_len !== '0) report_error($sformatf("walk read length %0d, expected 0", rd_len));
        if (rd_addr[4:0] !== 5'd0)
          report_error($sformatf("walk read address 0x%012h is not beat aligned", rd_addr));
        if (tag_busy[rd_tag])
          report_error($sformatf("walk read tag %0d reused while outstanding", rd_tag));
        if (!model.read_wanted(rd_addr))
          report_error($sformatf(
                       "walk read 0x%012h serves no waiting lookup of an in-range page", rd_addr));
        r.tag  = rd_tag;
        r.data = model.beat(rd_addr);
        check_resident(rd_addr, r);
        r.resp = model.bad_beat.exists(beat_index) ? (chance(50) ? 2'b10 : 2'b11) : 2'b00;
        r.due  = cycle_count + longint'(mem_latency) - 1;
        if (mem_jitter > 0) r.due += longint'(random_range(0, mem_jitter));
        tag_busy[rd_tag] = 1;
        reads.push_back(r);
        reads_outstanding++;
        reads_accepted++;
        last_read_accept_cycle = cycle_count;
        if (reads_of_beat.exists(beat_index)) reads_of_beat[beat_index]++;
        else reads_of_beat[beat_index] = 1;
        if (reads_outstanding > reads_peak) reads_peak = reads_outstanding;
        if (reads_outstanding > CW_TLB_WALKS)
          report_error($sformatf(
                       "%0d walk reads outstanding, limit %0d", reads_outstanding, CW_TLB_WALKS));
      end

      // Drive the next R beat, which the unit samples at the next edge
      index = chance(mem_gap_percent) ? -1 : pick_read();
      if (index >= 0) begin
        beat_valid <= 1'b1;
        beat_data  <= reads[index].data;
        beat_resp  <= reads[index].resp;
        beat_last  <= 1'b1;
        beat_tag   <= reads[index].tag;
        tag_busy[reads[index].tag] = 0;
        if (reads[index].resp != 2'b00) read_errors_returned++;
        else note_fill(reads[index]);
        reads.delete(index);
        reads_outstanding--;
        last_progress = cycle_count;
      end else begin
        beat_valid <= 1'b0;
        beat_last  <= 1'($urandom);
        beat_data  <= {8{$urandom}};
        beat_resp  <= 2'($urandom);
        beat_tag   <= CW_RD_TAG_W'($urandom);
      end

      rd_ready <= chance(mem_ready_percent);
    end
  end

endmodule
