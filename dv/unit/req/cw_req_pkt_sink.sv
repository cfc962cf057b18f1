// Request packet sink

module cw_req_pkt_sink
  import cw_req_tb_pkg::*;
(
    input wire clk,
    input wire rst_n,

    input  wire         pkt_valid,
    output logic        pkt_ready,
    input  wire [255:0] pkt_data,
    input  wire         pkt_head,
    input  wire         pkt_tail,
    input  wire         pkt_abort
);

  int          ready_percent = 100;

  bit          in_packet = 0;
  int          beat_index = 0;
  bit          second_due = 0;
  bit          was_stalled = 0;
  logic [258:0] stalled_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      pkt_ready   <= 1'b0;
      in_packet   = 0;
      beat_index  = 0;
      second_due  = 0;
      was_stalled = 0;
    end else begin
      bit accepted;
      accepted = pkt_valid && pkt_ready;

      // Check flit contiguity and a held beat
      if (second_due && !pkt_valid)
        report_error("second beat of a flit not valid in the cycle after the first");
      if (was_stalled && !pkt_valid) report_error("packet beat withdrawn before it was accepted");
      if (was_stalled && pkt_valid
          && {pkt_data, pkt_head, pkt_tail, pkt_abort} !== stalled_beat)
        report_error("packet beat changed while stalled");
      second_due = 0;

      // Check framing of an accepted beat
      if (accepted) begin
        if (!in_packet && !pkt_head) report_error("packet beat outside a packet without head");
        if (in_packet && pkt_head) report_error("head beat inside an open packet");
        if (pkt_head) begin
          in_packet  = 1;
          beat_index = 0;
        end
        if (pkt_tail && beat_index[0] == 1'b0)
          report_error("tail on the first beat of a flit");
        if (pkt_abort && !pkt_tail) report_error("abort without tail");
        if (beat_index[0] == 1'b0) second_due = 1;
        if (pkt_tail) in_packet = 0;
        beat_index++;
      end

      was_stalled  = pkt_valid && !pkt_ready;
      stalled_beat = {pkt_data, pkt_head, pkt_tail, pkt_abort};

      // Hold ready for the second beat of a flit
      pkt_ready <= second_due ? 1'b1 : chance(ready_percent);
    end
  end

endmodule
