// Register driver

module cw_tb_reg_drv
  import cw_tb_pkg::*;
#(
    parameter int NODE = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic [15:0] awaddr,
    output logic        awvalid,
    input  logic        awready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    output logic        wvalid,
    input  logic        wready,
    input  logic [ 1:0] bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [15:0] araddr,
    output logic        arvalid,
    input  logic        arready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rvalid,
    output logic        rready
);

  localparam int TIMEOUT = 2000;

  typedef enum int {
    IDLE,
    ADDRESS,
    RESPONSE
  } state_e;

  typedef struct {
    int ticket;
    int unsigned addr;
    logic [31:0] data;
    int expect_resp;
    logic [3:0] strb;
  } request_t;

  // Settings, changed by tests
  bit hold_response = 0;
  bit back_to_back = 0;

  longint cycle;
  request_t write_requests[$];
  request_t read_requests[$];
  int issued;
  logic [31:0] results[int];
  logic [1:0] responses[int];
  bit done[int];
  state_e write_state;
  state_e read_state;
  bit aw_done;
  bit w_done;
  int write_wait;
  int read_wait;
  int errors;
  int dropped;
  int reset_cycles;

  function automatic void error(string text);
    errors++;
    $display("[%0d] ERROR reg%0d: %s", cycle, NODE, text);
  endfunction

  // Queue an access and return its ticket, with the response it must get (-1 for any)
  function automatic int issue(bit write, int unsigned addr, logic [31:0] data,
                               int expect_resp = CW_AXI_RESP_OKAY, logic [3:0] strb = 4'hf);
    if (write) write_requests.push_back('{issued, addr, data, expect_resp, strb});
    else read_requests.push_back('{issued, addr, data, expect_resp, strb});
    return issued++;
  endfunction

  function automatic logic [1:0] response(int ticket);
    logic [1:0] value = responses.exists(ticket) ? responses[ticket] : 'x;
    responses.delete(ticket);
    return value;
  endfunction

  function automatic bit finished(int ticket);
    return done.exists(ticket);
  endfunction

  function automatic logic [31:0] result(int ticket);
    logic [31:0] value = results.exists(ticket) ? results[ticket] : 'x;
    results.delete(ticket);
    done.delete(ticket);
    return value;
  endfunction

  function automatic bit write_in_flight();
    return write_state == RESPONSE;
  endfunction

  function automatic bit read_in_flight();
    return read_state == RESPONSE;
  endfunction

  function automatic void complete_write(logic [31:0] value, logic [1:0] resp = 'x);
    request_t request = write_requests.pop_front();
    results[request.ticket] = value;
    responses[request.ticket] = resp;
    done[request.ticket] = 1;
    write_state <= IDLE;
    write_wait = 0;
  endfunction

  function automatic void complete_read(logic [31:0] value, logic [1:0] resp = 'x);
    request_t request = read_requests.pop_front();
    results[request.ticket] = value;
    responses[request.ticket] = resp;
    done[request.ticket] = 1;
    read_state <= IDLE;
    read_wait = 0;
  endfunction

  // Present the oldest queued write, or read, on the bus
  task automatic present_write();
    awaddr <= write_requests[0].addr[15:0];
    awvalid <= 1'b1;
    wdata <= write_requests[0].data;
    wstrb <= write_requests[0].strb;
    wvalid <= 1'b1;
    aw_done = 0;
    w_done = 0;
    write_state <= ADDRESS;
  endtask

  task automatic present_read();
    araddr <= read_requests[0].addr[15:0];
    arvalid <= 1'b1;
    read_state <= ADDRESS;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin

      // Drop accesses cut by reset, answered with X
      if (write_requests.size() > 0 && write_state != IDLE) begin
        $display("[%0d] reg%0d: write %h dropped by reset", cycle, NODE, write_requests[0].addr);
        dropped++;
        complete_write('x);
      end
      if (read_requests.size() > 0 && read_state != IDLE) begin
        $display("[%0d] reg%0d: read %h dropped by reset", cycle, NODE, read_requests[0].addr);
        dropped++;
        complete_read('x);
      end
      write_state <= IDLE;
      read_state <= IDLE;
      awvalid <= 1'b0;
      wvalid <= 1'b0;
      arvalid <= 1'b0;
      bready <= 1'b0;
      rready <= 1'b0;

      // The slave drives no valid from the second reset cycle on
      if (reset_cycles > 0 && (bvalid || rvalid))
        error($sformatf("BVALID %0d RVALID %0d in reset", bvalid, rvalid));
      reset_cycles++;
    end else begin
      reset_cycles = 0;

      // Catch responses with no access outstanding
      if (bvalid && write_state != RESPONSE) error("BVALID with no write outstanding");
      if (rvalid && read_state != RESPONSE) error("RVALID with no read outstanding");

      // Write path
      if (write_state != IDLE && ++write_wait > TIMEOUT) begin
        error($sformatf("write %h got no answer", write_requests[0].addr));
        awvalid <= 1'b0;
        wvalid <= 1'b0;
        bready <= 1'b0;
        complete_write('x);
      end else begin
        case (write_state)
          IDLE:
          if (write_requests.size() > 0) begin
            write_wait = 0;
            present_write();
          end
          ADDRESS: begin
            if (awvalid && awready) begin
              aw_done = 1;
              awvalid <= 1'b0;
            end
            if (wvalid && wready) begin
              w_done = 1;
              wvalid <= 1'b0;
            end
            if (aw_done && w_done) begin
              bready <= !hold_response;
              write_state <= RESPONSE;
            end
          end
          default: begin
            if (bvalid && bready) begin
              if (write_requests[0].expect_resp >= 0 && bresp != write_requests[0].expect_resp)
                error($sformatf("write %h BRESP %0d, expected %0d", write_requests[0].addr, bresp,
                                write_requests[0].expect_resp));
              bready <= 1'b0;
              complete_write('0, bresp);

              // Present the next queued write in the cycle after the B
              if (back_to_back && write_requests.size() > 0) present_write();
            end else begin
              bready <= !hold_response;
            end
          end
        endcase
      end

      // Read path
      if (read_state != IDLE && ++read_wait > TIMEOUT) begin
        error($sformatf("read %h got no answer", read_requests[0].addr));
        arvalid <= 1'b0;
        rready <= 1'b0;
        complete_read('x);
      end else begin
        case (read_state)
          IDLE:
          if (read_requests.size() > 0) begin
            read_wait = 0;
            present_read();
          end
          ADDRESS:
          if (arvalid && arready) begin
            arvalid <= 1'b0;
            rready <= !hold_response;
            read_state <= RESPONSE;
          end
          default: begin
            if (rvalid && rready) begin
              if (read_requests[0].expect_resp >= 0 && rresp != read_requests[0].expect_resp)
                error($sformatf("read %h RRESP %0d, expected %0d", read_requests[0].addr, rresp,
                                read_requests[0].expect_resp));
              rready <= 1'b0;
              complete_read(rdata, rresp);

              // Present the next queued read in the cycle after the R
              if (back_to_back && read_requests.size() > 0) present_read();
            end else begin
              rready <= !hold_response;
            end
          end
        endcase
      end
    end
  end

  initial begin
    cycle = 0;
    errors = 0;
    issued = 0;
    dropped = 0;
    reset_cycles = 0;
    write_state = IDLE;
    read_state = IDLE;
    write_wait = 0;
    read_wait = 0;
    awaddr = '0;
    awvalid = 0;
    wdata = '0;
    wstrb = '0;
    wvalid = 0;
    bready = 0;
    araddr = '0;
    arvalid = 0;
    rready = 0;
  end

endmodule
