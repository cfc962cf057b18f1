// Doorbell driver

module cw_tb_db_drv
  import cw_tb_pkg::*;
#(
    parameter int NODE = 0,
    parameter int ID_W = 8
) (
    input  logic            clk,
    input  logic            rst_n,
    output logic [ID_W-1:0] awid,
    output logic [    47:0] awaddr,
    output logic [     7:0] awlen,
    output logic [     2:0] awsize,
    output logic [     1:0] awburst,
    output logic            awvalid,
    input  logic            awready,
    output logic [   255:0] wdata,
    output logic [    31:0] wstrb,
    output logic            wlast,
    output logic            wvalid,
    input  logic            wready,
    input  logic [ID_W-1:0] bid,
    input  logic [     1:0] bresp,
    input  logic            bvalid,
    output logic            bready,
    output logic [ID_W-1:0] arid,
    output logic [    47:0] araddr,
    output logic [     7:0] arlen,
    output logic [     2:0] arsize,
    output logic [     1:0] arburst,
    output logic            arvalid,
    input  logic            arready,
    input  logic [ID_W-1:0] rid,
    input  logic [   255:0] rdata,
    input  logic [     1:0] rresp,
    input  logic            rlast,
    input  logic            rvalid,
    output logic            rready
);

  typedef struct {
    int seq;
    logic [ID_W-1:0] id;
    logic [47:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [255:0] data;
    logic [31:0] strb;
    logic [255:0] data_next;
    logic [31:0] strb_next;
    logic [1:0] resp;
    bit first_last;
    bit last;
    db_mode_e mode;
    int lead;
    int gap;
  } request_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0] resp;
    int seq;
  } expect_t;

  // Settings, changed by tests
  int bready_gap_percent = 0;

  longint cycle;
  request_t aw_queue[$];
  request_t w_queue[$];
  expect_t b_queue[$];
  int next_seq;
  bit aw_presented[int];
  bit aw_accepted[int];
  longint w_presented_cycle[int];
  int w_beat;
  int aw_wait;
  int errors;
  int accepted;
  int refused;
  int aw_stall_cycles;

  function automatic void error(string text);
    errors++;
    $display("[%0d] ERROR db%0d: %s", cycle, NODE, text);
  endfunction

  // Queue one doorbell beat with its expected response
  function automatic void push(logic [47:0] addr, logic [127:0] data, logic [1:0] resp,
                               db_mode_e mode = DB_TOGETHER, int lead = 0, int gap = 0,
                               bit last = 1);
    request_t request;
    request.seq = next_seq++;
    request.id = ID_W'(request.seq);
    request.addr = addr;
    request.len = 0;
    request.size = CW_DB_AWSIZE;
    request.burst = CW_AXI_BURST_INCR;
    request.data = {128'h0, data};
    request.strb = CW_DB_WSTRB;
    request.data_next = request.data;
    request.strb_next = request.strb;
    request.resp = resp;
    request.first_last = 0;
    request.last = last;
    request.mode = mode;
    request.lead = lead;
    request.gap = gap;
    aw_queue.push_back(request);
    w_queue.push_back(request);
    b_queue.push_back('{request.id, resp, request.seq});
  endfunction

  // Queue a doorbell with raw AXI fields
  function automatic void push_raw(logic [47:0] addr, logic [7:0] len, logic [2:0] size,
                                   logic [1:0] burst, logic [31:0] strb, logic [255:0] data,
                                   logic [1:0] resp);
    request_t request;
    request.seq = next_seq++;
    request.id = ID_W'(request.seq);
    request.addr = addr;
    request.len = len;
    request.size = size;
    request.burst = burst;
    request.data = data;
    request.strb = strb;
    request.data_next = data;
    request.strb_next = strb;
    request.resp = resp;
    request.first_last = 0;
    request.last = 1;
    request.mode = DB_AW_FIRST;
    request.lead = 0;
    request.gap = 0;
    aw_queue.push_back(request);
    w_queue.push_back(request);
    b_queue.push_back('{request.id, resp, request.seq});
  endfunction

  // Queue a doorbell of up to two distinct beats. Beat 0 carries the first data, strobes and
  // WLAST, every later beat the second ones, and WLAST of the second set goes on the final beat
  // only.
  function automatic void push_beats(logic [47:0] addr, logic [7:0] len, logic [2:0] size,
                                     logic [1:0] burst, logic [31:0] strb0, logic [31:0] strb1,
                                     bit last0, bit last1, logic [255:0] data0,
                                     logic [255:0] data1, logic [1:0] resp,
                                     db_mode_e mode = DB_TOGETHER, int lead = 0, int gap = 0);
    request_t request;
    request.seq = next_seq++;
    request.id = ID_W'(request.seq);
    request.addr = addr;
    request.len = len;
    request.size = size;
    request.burst = burst;
    request.data = data0;
    request.strb = strb0;
    request.data_next = data1;
    request.strb_next = strb1;
    request.resp = resp;
    request.first_last = last0;
    request.last = last1;
    request.mode = mode;
    request.lead = lead;
    request.gap = gap;
    aw_queue.push_back(request);
    w_queue.push_back(request);
    b_queue.push_back('{request.id, resp, request.seq});
  endfunction

  function automatic bit idle();
    return aw_queue.size() == 0 && w_queue.size() == 0 && b_queue.size() == 0;
  endfunction

  function automatic void flush();
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    aw_presented.delete();
    aw_accepted.delete();
    w_presented_cycle.delete();
    w_beat = 0;
    aw_wait = 0;
  endfunction

  // Read the doorbell window and check the SLVERR beats. The ID repeats 0x5a over the whole width,
  // so a wider ID sets its upper bits as well.
  task automatic read_check(logic [47:0] addr, logic [7:0] len);
    logic [ID_W-1:0] read_id = ID_W'({(ID_W + 7) / 8{8'h5a}});
    int beats = 0;
    @(posedge clk);
    arid <= read_id;
    araddr <= addr;
    arlen <= len;
    arsize <= CW_DB_AWSIZE;
    arburst <= CW_AXI_BURST_INCR;
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    while (beats <= int'(len)) begin
      @(posedge clk);
      if (rvalid && rready) begin
        if (rresp != CW_AXI_RESP_SLVERR) error($sformatf("read beat %0d RRESP %0d", beats, rresp));
        if (rdata != '0) error($sformatf("read beat %0d data not zero", beats));
        if (rid != read_id)
          error($sformatf("read beat %0d RID %h, expected %h", beats, rid, read_id));
        if (rlast != (beats == int'(len)))
          error($sformatf("read beat %0d of %0d RLAST %0d", beats, len + 1, rlast));
        beats++;
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      flush();
      awvalid <= 1'b0;
      wvalid <= 1'b0;
      bready <= 1'b0;
    end else begin

      // Check write responses in order
      if (bvalid && bready) begin
        if (b_queue.size() == 0) begin
          error("B with no doorbell outstanding");
        end else begin
          automatic expect_t expected = b_queue.pop_front();
          if (bid != expected.id) error($sformatf("BID %h expected %h", bid, expected.id));
          if (bresp != expected.resp)
            error($sformatf("doorbell %0d BRESP %0d expected %0d", expected.seq, bresp,
                            expected.resp));
          if (bresp == CW_AXI_RESP_OKAY) accepted++;
          else refused++;
          aw_presented.delete(expected.seq);
          aw_accepted.delete(expected.seq);
          w_presented_cycle.delete(expected.seq);
        end
      end
      bready <= !(bready_gap_percent > 0 && $urandom_range(99) < bready_gap_percent);

      // Drive write addresses
      if (awvalid && !awready) aw_stall_cycles++;
      if (awvalid && awready) begin
        aw_accepted[aw_queue[0].seq] = 1;
        void'(aw_queue.pop_front());
        awvalid <= 1'b0;
        aw_wait = (aw_queue.size() > 0) ? aw_queue[0].gap : 0;
      end
      if (!awvalid || awready) begin
        if (aw_wait > 0) begin
          aw_wait--;
        end else if (aw_queue.size() > 0 && !aw_presented.exists(aw_queue[0].seq)) begin
          automatic bit go = 1;
          if (aw_queue[0].mode == DB_W_FIRST)
            go = w_presented_cycle.exists(aw_queue[0].seq) &&
                 cycle >= w_presented_cycle[aw_queue[0].seq] + aw_queue[0].lead;
          if (go) begin
            awid <= aw_queue[0].id;
            awaddr <= aw_queue[0].addr;
            awlen <= aw_queue[0].len;
            awsize <= aw_queue[0].size;
            awburst <= aw_queue[0].burst;
            awvalid <= 1'b1;
            aw_presented[aw_queue[0].seq] = 1;
          end
        end
      end

      // Drive write data
      if (wvalid && wready) begin
        wvalid <= 1'b0;
        if (w_beat == int'(w_queue[0].len)) begin
          void'(w_queue.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (!wvalid || wready) begin
        if (w_queue.size() > 0) begin
          bit go;
          automatic int seq = w_queue[0].seq;
          case (w_queue[0].mode)
            DB_AW_FIRST: go = aw_accepted.exists(seq) || w_beat > 0;
            DB_TOGETHER: go = aw_presented.exists(seq);
            default: go = 1;
          endcase
          if (go) begin
            wdata <= (w_beat == 0) ? w_queue[0].data : w_queue[0].data_next;
            wstrb <= (w_beat == 0) ? w_queue[0].strb : w_queue[0].strb_next;
            if (w_beat == int'(w_queue[0].len)) wlast <= w_queue[0].last;
            else wlast <= (w_beat == 0) && w_queue[0].first_last;
            wvalid <= 1'b1;
            if (!w_presented_cycle.exists(seq)) w_presented_cycle[seq] = cycle;
          end
        end
      end
    end
  end

  initial begin
    cycle = 0;
    next_seq = 0;
    errors = 0;
    accepted = 0;
    refused = 0;
    aw_stall_cycles = 0;
    w_beat = 0;
    aw_wait = 0;
    awvalid = 0;
    wvalid = 0;
    bready = 0;
    arvalid = 0;
    rready = 1;
    awid = '0;
    awaddr = '0;
    awlen = '0;
    awsize = '0;
    awburst = '0;
    wdata = '0;
    wstrb = '0;
    wlast = 0;
    arid = '0;
    araddr = '0;
    arlen = '0;
    arsize = '0;
    arburst = '0;
  end

endmodule
