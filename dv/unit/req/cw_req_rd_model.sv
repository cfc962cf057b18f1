// Payload read slave model

module cw_req_rd_model
  import cw_req_tb_pkg::*;
(
    input wire clk,
    input wire rst_n,

    input  wire        rd_valid,
    output logic       rd_ready,
    input  wire [47:0] rd_addr,
    input  wire [ 7:0] rd_len,
    input  wire [ 7:0] rd_tag,

    output logic         beat_valid,
    output logic [255:0] beat_data,
    output logic [  1:0] beat_resp,
    output logic         beat_last,
    output logic [  7:0] beat_tag
);

  localparam int MaxOutstanding = 32;

  typedef struct {
    logic [7:0]  tag;
    logic [47:0] address;
    int          beats;
    int          sent;
    longint      due;
    longint      order;
  } burst_t;

  // Knobs, set by the test
  int     latency = 10;
  int     jitter = 0;
  int     ready_percent = 100;
  int     gap_percent = 0;
  bit     interleave = 0;

  burst_t bursts[$];
  bit     tag_busy[256];
  longint cycle = 0;
  longint accepted = 0;
  longint beats_sent = 0;
  int     peak_outstanding = 0;
  int     driven_index = -1;
  int     current_index = -1;
  bit     was_stalled = 0;
  logic [63:0] stalled_request;

  function automatic int outstanding();
    return bursts.size();
  endfunction

  // Drop every burst, as the AXI master does in reset
  function automatic void flush();
    bursts.delete();
    for (int i = 0; i < 256; i++) tag_busy[i] = 0;
    driven_index  = -1;
    current_index = -1;
  endfunction

  // Pick the burst that sends the next beat
  function automatic int pick_burst();
    int eligible[$];
    int best;
    for (int i = 0; i < bursts.size(); i++)
      if (bursts[i].due <= cycle && bursts[i].sent < bursts[i].beats) eligible.push_back(i);
    if (eligible.size() == 0) return -1;
    if (interleave) return eligible[$urandom%eligible.size()];
    if (current_index >= 0 && bursts[current_index].sent > 0
        && bursts[current_index].sent < bursts[current_index].beats)
      return current_index;
    best = eligible[0];
    foreach (eligible[i])
      if (bursts[eligible[i]].due < bursts[best].due) best = eligible[i];
    return best;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      flush();
      was_stalled = 0;
      rd_ready   <= 1'b0;
      beat_valid <= 1'b0;
      beat_last  <= 1'b0;
    end else begin
      burst_t b;
      int     index;
      int     delay;

      // Retire the beat seen at this edge
      if (driven_index >= 0) begin
        bursts[driven_index].sent++;
        beats_sent++;
        if (bursts[driven_index].sent == bursts[driven_index].beats) begin
          tag_busy[bursts[driven_index].tag] = 0;
          bursts.delete(driven_index);
          if (current_index == driven_index) current_index = -1;
          else if (current_index > driven_index) current_index--;
        end
      end
      driven_index = -1;

      // Check a stalled request is held
      if (was_stalled && !rd_valid) report_error("read request withdrawn before it was accepted");
      if (was_stalled && rd_valid && {rd_addr, rd_len, rd_tag} !== stalled_request)
        report_error("read request changed while stalled");
      was_stalled = rd_valid && !rd_ready;
      stalled_request = {rd_addr, rd_len, rd_tag};

      // Accept a read request
      if (rd_valid && rd_ready) begin
        b.tag = rd_tag;
        b.address = {rd_addr[47:5], 5'd0};
        b.beats = int'(rd_len) + 1;
        b.sent = 0;
        delay = latency - 1;
        if (jitter > 0) delay += int'($urandom % (jitter + 1));
        b.due = cycle + longint'(delay);
        b.order = accepted;
        accepted++;
        if (tag_busy[rd_tag])
          report_error($sformatf("read tag %0d reused while outstanding", rd_tag));
        if (bursts.size() + 1 > MaxOutstanding)
          report_error($sformatf("%0d reads outstanding, limit %0d", bursts.size() + 1,
                                 MaxOutstanding));
        if ((b.address & 48'hfff) + 48'(b.beats * 32) > 48'h1000)
          report_error($sformatf("read 0x%012h len %0d crosses a 4 KB page", rd_addr, rd_len));
        if ((b.address & 48'hff) + 48'(b.beats * 32) > 48'h100)
          report_error($sformatf("read 0x%012h len %0d crosses a 256-byte burst boundary",
                                 rd_addr, rd_len));
        tag_busy[rd_tag] = 1;
        bursts.push_back(b);
        if (bursts.size() > peak_outstanding) peak_outstanding = bursts.size();
      end

      // Drive the next R beat
      index = chance(gap_percent) ? -1 : pick_burst();
      if (index >= 0) begin
        logic [47:0] address;
        address = bursts[index].address + 48'(bursts[index].sent * 32);
        beat_valid <= 1'b1;
        beat_data <= memory_beat(address);
        beat_resp <= bad_beat.exists(longint'(address[47:5])) ? 2'b10 : 2'b00;
        beat_last <= (bursts[index].sent == bursts[index].beats - 1);
        beat_tag <= bursts[index].tag;
        driven_index = index;
        current_index = index;
      end else begin
        beat_valid <= 1'b0;
        beat_last  <= 1'b0;
        beat_data  <= {8{$urandom}};
        beat_tag   <= 8'($urandom);
      end

      rd_ready <= chance(ready_percent);
    end
  end

endmodule
