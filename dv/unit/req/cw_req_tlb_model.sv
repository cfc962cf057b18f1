// Translation client model

module cw_req_tlb_model
  import cw_req_tb_pkg::*;
(
    input wire clk,
    input wire rst_n,

    input  wire         lk_valid,
    output logic        lk_ready,
    input  wire  [35:0] lk_page,
    input  wire  [ 7:0] lk_ctx,
    input  wire         lk_read,
    input  wire         lk_write,

    output logic        res_valid,
    input  wire         res_ready,
    output logic [35:0] res_frame,
    output logic        res_fault,
    output logic        res_epoch,

    input wire rel_valid,
    input wire rel_epoch
);

  localparam int Places = 8;

  typedef struct {
    logic [35:0] frame;
    logic        fault;
    logic        epoch;
    longint      due;
  } result_t;

  // Knobs, set by the test
  int ready_percent = 100;
  int latency_min = 2;
  int latency_max = 2;
  int epoch_percent = 2;

  // Page owners, filled by the test, and lookups it expects in order
  int owner[longint unsigned];
  lookup_t expected[$];

  result_t results[$];
  int charged[2];
  logic epoch = 1'b0;
  longint cycle = 0;
  longint lookups = 0;
  longint faults = 0;
  longint releases = 0;
  longint last_due = 0;

  // Return the frame of an NLA page, distinct from every page the test uses
  function automatic logic [35:0] frame_of(input logic [35:0] page);
    return page ^ 36'h8_0000_0000;
  endfunction

  bit flushed = 0;

  // Drop expectations of commands lost in a reset. A lookup in the cycle that
  // asserts reset belongs to a lost command, so it is not checked.
  function automatic void flush();
    expected.delete();
    flushed = 1;
  endfunction

  // Compare a lookup with the oldest one expected
  function automatic void check_lookup(input logic [35:0] page, input logic [7:0] ctx);
    lookup_t e;
    if (flushed) return;
    if (expected.size() == 0) begin
      report_error($sformatf("lookup of page 0x%09h ctx %0d with none expected", page, ctx));
      return;
    end
    e = expected.pop_front();
    if (e.page !== page || e.ctx !== ctx)
      report_error($sformatf("lookup of page 0x%09h ctx %0d, expected page 0x%09h ctx %0d", page,
                             ctx, e.page, e.ctx));
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      lk_ready  <= 1'b0;
      res_valid <= 1'b0;
      results.delete();
      charged[0] = 0;
      charged[1] = 0;
      last_due   = 0;
      flushed    = 0;
    end else begin
      // Check the lookup against the command that should make it
      if (lk_valid && lk_ready) begin
        result_t r;
        longint unsigned page;
        page = longint'(lk_page);
        check_lookup(lk_page, lk_ctx);
        if (lk_read !== 1'b1 || lk_write !== 1'b0)
          report_error($sformatf(
                       "lookup of page 0x%09h with read %b write %b", lk_page, lk_read, lk_write));
        r.fault = !owner.exists(page) || owner[page] != int'(lk_ctx);
        r.frame = r.fault ? 36'($urandom) : frame_of(lk_page);
        r.epoch = epoch;
        r.due   = cycle + longint'(random_range(latency_min, latency_max));
        if (r.due < last_due) r.due = last_due;
        last_due = r.due;
        charged[epoch]++;
        lookups++;
        if (r.fault) faults++;
        results.push_back(r);
        if (chance(epoch_percent)) epoch = !epoch;
      end

      // Retire the result taken
      if (res_valid && res_ready) void'(results.pop_front());

      // Present the oldest result once due, in lookup order
      if (results.size() > 0 && results[0].due <= cycle) begin
        res_valid <= 1'b1;
        res_frame <= results[0].frame;
        res_fault <= results[0].fault;
        res_epoch <= results[0].epoch;
      end else begin
        res_valid <= 1'b0;
        res_frame <= 36'($urandom);
        res_fault <= 1'($urandom);
        res_epoch <= 1'($urandom);
      end

      // Release a charge
      if (rel_valid) begin
        releases++;
        if (charged[rel_epoch] == 0)
          report_error($sformatf("release of epoch %0d with nothing charged", rel_epoch));
        else charged[rel_epoch]--;
      end

      // Refuse lookups while every result place is taken
      lk_ready <= chance(ready_percent) && results.size() < Places;
    end
  end

endmodule
