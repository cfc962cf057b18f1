// Translation client model

module cw_tlb_client
  import cw_tlb_tb_pkg::*;
  import cw_tlb_ref_pkg::*;
#(
    parameter int Index = 0
) (
    input wire clk,
    input wire rst_n,

    output logic  lk_valid,
    input  wire   lk_ready,
    output page_t lk_page,
    output ctx_t  lk_ctx,
    output logic  lk_read,
    output logic  lk_write,

    input  wire         res_valid,
    output logic        res_ready,
    input  wire frame_t res_frame,
    input  wire         res_fault,
    input  wire         res_epoch,

    output logic rel_valid,
    output logic rel_epoch
);

  int                       reset_edges = 0;
  bit                       stalled = 0;
  logic    [CW_FRAME_W+1:0] stalled_result;
  bit                       reset_flagged = 0;
  lookup_t                  offered;

  // Pick a held result whose hold time has passed
  function automatic int due_release();
    int due[$];
    foreach (held[Index][i]) begin
      if (held[Index][i].released < 0 && held[Index][i].release_at <= cycle_count) due.push_back(i);
    end
    if (due.size() == 0) return -1;
    return due[$urandom%due.size()];
  endfunction

  // Compare one result against the table and the latency rule
  function automatic void check_result(inout record_t r);
    string allowed;
    if (!model.acceptable(r.lookup, r.accepted, r.fault, r.frame, allowed))
      report_error($sformatf(
                   "client %0d page 0x%09h ctx %0d r%0d w%0d (accepted %0d): %s, allowed%s",
                   Index,
                   r.lookup.page,
                   r.lookup.ctx,
                   r.lookup.read,
                   r.lookup.write,
                   r.accepted,
                   r.fault ? "fault" : $sformatf(
                       "frame 0x%09h", r.frame
                   ),
                   allowed
                   ));
    if (r.lookup.expect_hit) begin
      int latency;
      latency = int'(r.first_valid - r.accepted);
      hit_checks++;
      if (latency < hit_latency_min) hit_latency_min = latency;
      if (latency > hit_latency_max) hit_latency_max = latency;
      if (latency != 2)
        report_error($sformatf(
                     "client %0d hit on page 0x%09h answered after %0d cycles, expected 2",
                     Index,
                     r.lookup.page,
                     latency
                     ));
    end
  endfunction

  always @(posedge clk) begin
    reset_edges = rst_n ? 0 : reset_edges + 1;

    if (!rst_n) begin
      outstanding[Index].delete();
      held[Index].delete();
      stalled = 0;
      rel_valid <= 1'b0;
      res_ready <= 1'b0;

      // Check the ports are quiet once the first reset edge has passed
      if (reset_edges > 1 && !reset_flagged && (lk_ready !== 1'b0 || res_valid !== 1'b0)) begin
        report_error($sformatf(
                     "client %0d lk_ready %b res_valid %b during reset", Index, lk_ready, res_valid
                     ));
        reset_flagged = 1;
      end
    end else begin
      int index;
      reset_flagged = 0;

      // Drop results whose release has reached the unit
      for (int i = held[Index].size() - 1; i >= 0; i--) begin
        if (held[Index][i].released >= 0 && held[Index][i].released <= cycle_count)
          held[Index].delete(i);
      end

      // Check a stalled result is held
      if (stalled && !res_valid) report_error($sformatf("client %0d result withdrawn", Index));
      if (stalled && res_valid && {res_fault, res_epoch, res_frame} !== stalled_result)
        report_error($sformatf("client %0d result changed while stalled", Index));
      stalled = res_valid && !res_ready;
      stalled_result = {res_fault, res_epoch, res_frame};

      // Note the first cycle of each result
      if (res_valid && outstanding[Index].size() != 0 && outstanding[Index][0].first_valid < 0)
        outstanding[Index][0].first_valid = cycle_count;

      // Take a result
      if (res_valid && res_ready) begin
        last_progress = cycle_count;
        if (outstanding[Index].size() == 0)
          report_error($sformatf("client %0d result with no lookup outstanding", Index));
        else begin
          record_t r;
          int hold;
          r = outstanding[Index].pop_front();
          r.delivered = cycle_count;
          r.fault = res_fault;
          r.frame = res_frame;
          r.epoch = res_epoch;
          check_result(r);
          note_epoch(res_epoch, Index);
          if (model.pending.exists(r.lookup.page) && model.pending[r.lookup.page] != 0)
            model.pending[r.lookup.page]--;
          hold = r.lookup.hold >= 0 ? r.lookup.hold :
              int'(random_range(hold_min[Index], hold_max[Index]));
          r.release_at = cycle_count + longint'(hold);
          r.released = -1;
          results_delivered++;
          if (res_fault) faults_delivered++;
          held[Index].push_back(r);
          last_result[Index] = r;
        end
      end

      // Release one held translation per cycle
      index = due_release();
      rel_valid <= index >= 0;
      rel_epoch <= index >= 0 ? held[Index][index].epoch : 1'($urandom);
      if (index >= 0) held[Index][index].released = cycle_count + 1;

      res_ready <= chance(res_ready_percent[Index]);
    end
  end

  // Lookup driver, which keeps offering through reset so that a lookup is up in the first cycle
  always @(posedge clk) begin
    if (lk_valid && lk_ready && rst_n) begin
      record_t r;
      if (last_accept_cycle == cycle_count)
        report_error($sformatf("client %0d lookup accepted in a cycle that already took one", Index
                     ));
      last_accept_cycle = cycle_count;
      if (first_accept_mark < 0) first_accept_mark = cycle_count;
      last_progress = cycle_count;
      lookups_accepted++;
      r.lookup = offered;
      r.accepted = cycle_count;
      r.first_valid = -1;
      r.delivered = -1;
      r.released = -1;
      outstanding[Index].push_back(r);
      if (resident_from.exists(r.lookup.page) && resident_from[r.lookup.page] <= cycle_count)
        resident_lookups++;
      if (model.pending.exists(r.lookup.page)) model.pending[r.lookup.page]++;
      else model.pending[r.lookup.page] = 1;
      offering[Index] = 0;
    end

    // Offer the next lookup once its cycle has come
    if (!offering[Index] && lookup_queue[Index].size() != 0
        && lookup_queue[Index][0].offer_at <= cycle_count + 1
        && !chance(
            lookup_gap_percent[Index]
        )) begin
      offered = lookup_queue[Index].pop_front();
      offering[Index] = 1;
    end
    lk_valid <= offering[Index];
    if (offering[Index]) begin
      lk_page  <= offered.page;
      lk_ctx   <= offered.ctx;
      lk_read  <= offered.read;
      lk_write <= offered.write;
    end else begin
      lk_page  <= page_t'({$urandom, $urandom});
      lk_ctx   <= ctx_t'($urandom);
      lk_read  <= 1'($urandom);
      lk_write <= 1'($urandom);
    end
  end

endmodule
