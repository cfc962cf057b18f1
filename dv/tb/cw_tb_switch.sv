// Two-node switch model

module cw_tb_switch
  import cw_tb_pkg::*;
#(
    parameter int PARTNER_REQ_FLITS = 64,
    parameter int PARTNER_RSP_FLITS = 16
) (
    input logic clk,
    input logic [NODES-1:0] rst_n,

    // engine egress into the switch
    input  logic [NODES-1:0]         in_valid,
    input  logic [NODES-1:0][255:0]  in_data,
    input  logic [NODES-1:0]         in_vc,
    input  logic [NODES-1:0]         in_head,
    input  logic [NODES-1:0]         in_tail,
    input  logic [NODES-1:0]         in_abort,
    output logic [NODES-1:0]         in_credit_valid,
    output logic [NODES-1:0]         in_credit_vc,

    // switch out to engine ingress
    output logic [NODES-1:0]         out_valid,
    output logic [NODES-1:0][255:0]  out_data,
    output logic [NODES-1:0]         out_vc,
    output logic [NODES-1:0]         out_head,
    output logic [NODES-1:0]         out_tail,
    output logic [NODES-1:0]         out_abort,
    input  logic [NODES-1:0]         out_credit_valid,
    input  logic [NODES-1:0]         out_credit_vc
);

  // Input index NODES is the injection port used by tests
  localparam int INPUTS = NODES + 1;
  localparam int INJECT = NODES;

  typedef struct {
    logic [255:0] data;
    logic head;
    logic tail;
    logic abort;
    int dst;
    longint ready_cycle;
  } beat_t;

  typedef struct {
    logic vc;
    longint ready_cycle;
  } credit_t;

  // Settings, changed by tests
  int forward_delay_max = 0;
  int credit_delay_max = 0;
  int credit_delay_fixed[2] = '{0, 0};
  int credit_hold_percent[2] = '{0, 0};
  int credit_hold_max[2] = '{0, 0};
  int response_delay = 0;
  int response_delay_from[INPUTS];
  bit hold[INPUTS];
  bit inject_in_reset = 0;
  int node_numbers[NODES];
  bit drop_absent = 0;

  longint cycle;
  beat_t in_queue[INPUTS][2][$];
  longint last_ready[INPUTS][2];
  int in_flits[INPUTS][2];
  bit in_open[INPUTS][2];
  bit in_second[INPUTS][2];
  int in_dst[INPUTS][2];
  bit in_discard[INPUTS][2];
  credit_t credit_queue[NODES][$];
  longint credit_hold_end[NODES][2];
  int credit_owed[NODES][2];
  bit credit_stop[NODES][2];

  int out_credits[NODES][2];
  int out_lock[NODES][2];
  bit out_cut[NODES][2];
  bit out_second[NODES];
  beat_t out_pending[NODES];
  int out_pending_src[NODES];
  logic out_pending_vc[NODES];
  bit out_last_vc[NODES];
  int errors;
  int packets_cut;
  int packets_absent;
  longint flits_forwarded;

  function automatic void error(string text);
    errors++;
    $display("[%0d] ERROR switch: %s", cycle, text);
  endfunction

  function automatic int ingress_depth(int vc);
    return vc ? CW_INGRESS_RSP_FLITS : CW_INGRESS_REQ_FLITS;
  endfunction

  function automatic int partner_depth(int vc);
    return vc ? PARTNER_RSP_FLITS : PARTNER_REQ_FLITS;
  endfunction

  // Output port of the header's destination node, -1 when no node has that number
  function automatic int header_dst(logic [255:0] data);
    int number = int'(data[CW_HDR_DST_NODE_LSB+:CW_NODE_W]);
    for (int n = 0; n < NODES; n++) if (node_numbers[n] == number) return n;
    return -1;
  endfunction

  // Free one flit of input buffer and queue its credit
  function automatic void release_flit(int src, int vc);
    longint delay = credit_delay_fixed[vc];
    in_flits[src][vc]--;
    if (src == INJECT) return;
    if (credit_delay_max > 0) delay += $urandom_range(credit_delay_max);
    credit_queue[src].push_back('{vc[0], cycle + delay});
  endfunction

  function automatic bit credit_shaping();
    for (int vc = 0; vc < 2; vc++)
      if (credit_delay_fixed[vc] > 0 || credit_hold_percent[vc] > 0) return 1;
    for (int n = 0; n < NODES; n++) if (credit_stop[n][0] || credit_stop[n][1]) return 1;
    return 0;
  endfunction

  // Start random credit holds on each VC
  function automatic void update_credit_holds(int node);
    for (int vc = 0; vc < 2; vc++)
      if (cycle >= credit_hold_end[node][vc] && credit_hold_percent[vc] > 0 &&
          $urandom_range(99) < credit_hold_percent[vc])
        credit_hold_end[node][vc] = cycle + 1 + $urandom_range(credit_hold_max[vc]);
  endfunction

  // Pick the credit to return, or -1. Without per-VC shaping the queue head goes first. With
  // shaping each VC keeps its own order, so a held or delayed VC does not block the other one.
  function automatic int credit_pick(int node);
    bit seen[2] = '{0, 0};
    if (!credit_shaping()) return (credit_queue[node][0].ready_cycle <= cycle) ? 0 : -1;
    foreach (credit_queue[node][i]) begin
      automatic int vc = int'(credit_queue[node][i].vc);
      if (seen[vc]) continue;
      seen[vc] = 1;
      if (credit_queue[node][i].ready_cycle <= cycle && cycle >= credit_hold_end[node][vc] &&
          !credit_stop[node][vc])
        return i;
      if (seen[0] && seen[1]) break;
    end
    return -1;
  endfunction

  // Pop the flit at the head of an input queue
  function automatic void pop_flit(int src, int vc, output beat_t first, output beat_t second);
    first = in_queue[src][vc].pop_front();
    second = in_queue[src][vc].pop_front();
    release_flit(src, vc);
  endfunction

  // SEND packets a test placed on the link, not yet seen at their destination
  int injected_sends[NODES];

  // Test hook: queue a whole packet on the injection port
  function automatic void inject(int dst, int vc, logic [255:0] beats[$], longint at_cycle);
    beat_t beat;
    if (vc == CW_VC_REQ && beats.size() > 0 && beats[0][CW_HDR_TYPE_LSB+:4] == CW_PKT_SEND &&
        dst < NODES)
      injected_sends[dst]++;
    foreach (beats[i]) begin
      beat.data = beats[i];
      beat.head = (i == 0);
      beat.tail = (i == beats.size() - 1);
      beat.abort = 0;
      beat.dst = dst;
      beat.ready_cycle = at_cycle;
      in_queue[INJECT][vc].push_back(beat);
      if (i % 2 == 1) in_flits[INJECT][vc]++;
    end
  endfunction

  function automatic int queued_beats(int src, int vc);
    return in_queue[src][vc].size();
  endfunction

  function automatic bit idle();
    for (int s = 0; s < INPUTS; s++)
      for (int vc = 0; vc < 2; vc++) if (in_queue[s][vc].size() != 0) return 0;
    for (int n = 0; n < NODES; n++) if (out_second[n] || credit_queue[n].size() != 0) return 0;
    return 1;
  endfunction

  // Clear the switch port of a node in reset
  function automatic void reset_port(int node);
    for (int vc = 0; vc < 2; vc++) begin
      for (int d = 0; d < NODES; d++)
        if (d != node && out_lock[d][vc] == node && !(out_second[d] && out_pending_vc[d] == vc))
          out_cut[d][vc] = 1;
      in_queue[node][vc].delete();
      in_flits[node][vc] = 0;
      in_open[node][vc] = 0;
      in_second[node][vc] = 0;
      in_discard[node][vc] = 0;
      last_ready[node][vc] = 0;
      out_credits[node][vc] = ingress_depth(vc);
      if (out_lock[node][vc] >= 0) begin
        if (out_lock[node][vc] != node) in_discard[out_lock[node][vc]][vc] = 1;
        out_lock[node][vc] = -1;
      end
      out_cut[node][vc] = 0;
      credit_owed[node][vc] = 0;
    end
    credit_queue[node].delete();
    credit_hold_end[node] = '{0, 0};

    // End a flit in progress from this node as a cut packet
    for (int d = 0; d < NODES; d++)
      if (d != node && out_second[d] && out_pending_src[d] == node && !out_pending[d].tail) begin
        packets_cut++;
        $display("[%0d] switch: cut packet to node %0d ends with an abort beat", cycle, d);
        out_pending[d].tail = 1;
        out_pending[d].abort = 1;
        out_lock[d][out_pending_vc[d]] = -1;
      end
    if (out_second[node]) begin
      if (out_pending_src[node] != node && !out_pending[node].tail)
        in_discard[out_pending_src[node]][out_pending_vc[node]] = 1;
      out_second[node] = 0;
    end
  endfunction

  // Drop whole packets at input heads that cannot be delivered
  function automatic void drop_heads(int src, int vc);
    while (in_queue[src][vc].size() >= 2) begin
      beat_t first = in_queue[src][vc][0];
      bit absent = first.head && first.dst < 0;
      bit drop = in_discard[src][vc] || absent ||
          (first.head && !rst_n[first.dst] && !(src == INJECT && inject_in_reset));
      if (!drop) break;
      if (absent) packets_absent++;
      if (first.head) in_discard[src][vc] = 1;
      if (in_queue[src][vc][1].tail) in_discard[src][vc] = 0;
      void'(in_queue[src][vc].pop_front());
      void'(in_queue[src][vc].pop_front());
      release_flit(src, vc);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;

    // Capture engine egress beats
    for (int s = 0; s < NODES; s++) begin
      if (!rst_n[s]) begin
        reset_port(s);
      end else if (in_valid[s]) begin
        automatic int vc = int'(in_vc[s]);
        beat_t beat;
        beat.data = in_data[s];
        beat.head = in_head[s];
        beat.tail = in_tail[s];
        beat.abort = in_abort[s];
        if (in_second[s][1-vc]) error($sformatf("node %0d VC changed inside a flit", s));
        if (!in_second[s][vc]) begin
          if (in_head[s] == in_open[s][vc])
            error($sformatf("node %0d VC %0d head %0d with packet open %0d", s, vc, in_head[s],
                            in_open[s][vc]));
          if (in_tail[s] || in_abort[s])
            error($sformatf("node %0d tail or abort on a first flit beat", s));
          if (in_head[s]) begin
            in_dst[s][vc] = header_dst(in_data[s]);
            if (in_dst[s][vc] < 0 && !drop_absent)
              error($sformatf("node %0d sent to absent node %0d", s,
                              in_data[s][CW_HDR_DST_NODE_LSB+:CW_NODE_W]));
            if (in_data[s][CW_HDR_TYPE_LSB+CW_PKT_VC_BIT] != vc[0])
              error($sformatf("node %0d packet type on the wrong VC", s));
          end
          in_open[s][vc] = 1;
          in_flits[s][vc]++;

          // Count flits against the credits given, including those still on the way back
          credit_owed[s][vc]++;
          if (credit_owed[s][vc] > partner_depth(vc))
            error($sformatf("node %0d VC %0d sent a flit without credit (%0d owed of %0d)", s, vc,
                            credit_owed[s][vc], partner_depth(vc)));
          begin
            automatic longint ready_cycle = cycle;
            if (forward_delay_max > 0) ready_cycle += $urandom_range(forward_delay_max);
            if (vc == 1) ready_cycle += response_delay + response_delay_from[s];
            if (ready_cycle > last_ready[s][vc]) last_ready[s][vc] = ready_cycle;
          end
        end else if (in_head[s]) begin
          error($sformatf("node %0d head on a second flit beat", s));
        end
        if (in_abort[s] && !in_tail[s]) error($sformatf("node %0d abort without tail", s));
        beat.dst = in_dst[s][vc];
        beat.ready_cycle = last_ready[s][vc];
        in_queue[s][vc].push_back(beat);
        if (in_second[s][vc] && in_tail[s]) in_open[s][vc] = 0;
        in_second[s][vc] = !in_second[s][vc];
      end else if (in_second[s][0] || in_second[s][1]) begin
        error($sformatf("node %0d flit beats not consecutive", s));
        in_second[s][0] = 0;
        in_second[s][1] = 0;
      end
    end

    // Take credits returned by engine ingress
    for (int d = 0; d < NODES; d++) begin
      if (rst_n[d] && out_credit_valid[d]) begin
        automatic int vc = int'(out_credit_vc[d]);
        out_credits[d][vc]++;
        if (out_credits[d][vc] > ingress_depth(vc))
          error($sformatf("node %0d returned more VC %0d credits than it holds", d, vc));
      end
    end

    // Discard undeliverable packets
    for (int s = 0; s < INPUTS; s++) for (int vc = 0; vc < 2; vc++) drop_heads(s, vc);

    // Forward one beat per output
    for (int d = 0; d < NODES; d++) begin
      out_valid[d] <= 1'b0;
      out_head[d] <= 1'b0;
      out_tail[d] <= 1'b0;
      out_abort[d] <= 1'b0;
      if (!rst_n[d] && !inject_in_reset) continue;
      if (out_second[d]) begin
        out_valid[d] <= 1'b1;
        out_data[d] <= out_pending[d].data;
        out_vc[d] <= out_pending_vc[d];
        out_head[d] <= 1'b0;
        out_tail[d] <= out_pending[d].tail;
        out_abort[d] <= out_pending[d].abort;
        out_second[d] = 0;
        flits_forwarded++;
      end else begin
        int choice_src[2];
        bit choice_ok[2];
        int vc_pick;
        for (int vc = 0; vc < 2; vc++) begin
          choice_ok[vc] = 0;
          if (out_credits[d][vc] == 0) continue;
          if (out_cut[d][vc]) begin
            choice_ok[vc] = 1;
            choice_src[vc] = -1;
            continue;
          end
          if (out_lock[d][vc] >= 0) begin
            automatic int s = out_lock[d][vc];
            if (!hold[s] && in_queue[s][vc].size() >= 2 && in_queue[s][vc][0].ready_cycle <= cycle)
            begin
              choice_ok[vc] = 1;
              choice_src[vc] = s;
            end
          end else begin
            automatic int start = $urandom_range(INPUTS - 1);
            for (int k = 0; k < INPUTS; k++) begin
              automatic int s = (start + k) % INPUTS;
              if (!rst_n[d] && s != INJECT) continue;
              if (hold[s] || in_queue[s][vc].size() < 2) continue;
              if (!in_queue[s][vc][0].head || in_queue[s][vc][0].dst != d) continue;
              if (in_queue[s][vc][0].ready_cycle > cycle) continue;
              choice_ok[vc] = 1;
              choice_src[vc] = s;
              break;
            end
          end
        end
        vc_pick = -1;
        if (choice_ok[0] && choice_ok[1]) vc_pick = out_last_vc[d] ? 0 : 1;
        else if (choice_ok[0]) vc_pick = 0;
        else if (choice_ok[1]) vc_pick = 1;
        if (vc_pick >= 0) begin
          beat_t first;
          beat_t second;
          automatic int s = choice_src[vc_pick];
          if (s < 0) begin
            first.data = '0;
            first.head = 0;
            first.tail = 0;
            first.abort = 0;
            second = first;
            second.tail = 1;
            second.abort = 1;
            out_cut[d][vc_pick] = 0;
            packets_cut++;
            $display("[%0d] switch: cut packet to node %0d VC %0d ended with an abort flit", cycle,
                     d, vc_pick);
            out_lock[d][vc_pick] = -1;
          end else begin
            pop_flit(s, vc_pick, first, second);
            out_lock[d][vc_pick] = second.tail ? -1 : s;
          end
          out_credits[d][vc_pick]--;
          out_last_vc[d] = vc_pick[0];
          out_valid[d] <= 1'b1;
          out_data[d] <= first.data;
          out_vc[d] <= vc_pick[0];
          out_head[d] <= first.head;
          out_tail[d] <= 1'b0;
          out_abort[d] <= 1'b0;
          out_second[d] = 1;
          out_pending[d] = second;
          out_pending_src[d] = s;
          out_pending_vc[d] = vc_pick[0];
        end
      end
    end

    // Return credits to engine egress
    for (int s = 0; s < NODES; s++) begin
      automatic int pick = -1;
      in_credit_valid[s] <= 1'b0;
      if (rst_n[s]) update_credit_holds(s);
      if (rst_n[s] && credit_queue[s].size() > 0) pick = credit_pick(s);
      if (pick >= 0) begin
        automatic credit_t credit = credit_queue[s][pick];
        credit_queue[s].delete(pick);
        credit_owed[s][int'(credit.vc)]--;
        in_credit_valid[s] <= 1'b1;
        in_credit_vc[s] <= credit.vc;
      end
    end
  end

  initial begin
    cycle = 0;
    errors = 0;
    packets_cut = 0;
    packets_absent = 0;
    flits_forwarded = 0;
    out_valid = '0;
    out_head = '0;
    out_tail = '0;
    out_abort = '0;
    out_data = '0;
    out_vc = '0;
    in_credit_valid = '0;
    in_credit_vc = '0;
    for (int s = 0; s < INPUTS; s++) begin
      hold[s] = 0;
      response_delay_from[s] = 0;
      for (int vc = 0; vc < 2; vc++) begin
        last_ready[s][vc] = 0;
        in_flits[s][vc] = 0;
        in_open[s][vc] = 0;
        in_second[s][vc] = 0;
        in_dst[s][vc] = 0;
        in_discard[s][vc] = 0;
      end
    end
    for (int d = 0; d < NODES; d++) begin
      node_numbers[d] = d;
      out_second[d] = 0;
      out_last_vc[d] = 0;
      credit_hold_end[d] = '{0, 0};
      for (int vc = 0; vc < 2; vc++) begin
        credit_owed[d][vc] = 0;
        credit_stop[d][vc] = 0;
        out_credits[d][vc] = ingress_depth(vc);
        out_lock[d][vc] = -1;
        out_cut[d][vc] = 0;
      end
    end
  end

endmodule
