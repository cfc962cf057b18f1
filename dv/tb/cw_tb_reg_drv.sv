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
    WRITE_ADDR,
    WRITE_RESP,
    READ_ADDR,
    READ_DATA
  } state_e;

  typedef struct {
    bit write;
    int unsigned addr;
    logic [31:0] data;
  } request_t;

  longint cycle;
  request_t requests[$];
  int issued;
  int completed;
  logic [31:0] results[int];
  state_e state;
  bit aw_done;
  bit w_done;
  int wait_cycles;
  int errors;

  function automatic void error(string text);
    errors++;
    $display("[%0d] ERROR reg%0d: %s", cycle, NODE, text);
  endfunction

  // Queue an access and return its ticket
  function automatic int issue(bit write, int unsigned addr, logic [31:0] data);
    requests.push_back('{write, addr, data});
    return issued++;
  endfunction

  function automatic bit finished(int ticket);
    return completed > ticket;
  endfunction

  function automatic logic [31:0] result(int ticket);
    logic [31:0] value = results.exists(ticket) ? results[ticket] : 'x;
    results.delete(ticket);
    return value;
  endfunction

  // Finish the current access, also when it times out
  function automatic void complete(logic [31:0] value);
    results[completed] = value;
    completed++;
    void'(requests.pop_front());
    state <= IDLE;
    wait_cycles = 0;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (state != IDLE && ++wait_cycles > TIMEOUT) begin
      error($sformatf("%s %h got no answer", requests[0].write ? "write" : "read",
                      requests[0].addr));
      awvalid <= 1'b0;
      wvalid <= 1'b0;
      arvalid <= 1'b0;
      bready <= 1'b0;
      rready <= 1'b0;
      complete('x);
    end else begin
      case (state)
        IDLE:
        if (requests.size() > 0) begin
          wait_cycles = 0;
          if (requests[0].write) begin
            awaddr <= requests[0].addr[15:0];
            awvalid <= 1'b1;
            wdata <= requests[0].data;
            wstrb <= 4'hf;
            wvalid <= 1'b1;
            aw_done = 0;
            w_done = 0;
            state <= WRITE_ADDR;
          end else begin
            araddr <= requests[0].addr[15:0];
            arvalid <= 1'b1;
            state <= READ_ADDR;
          end
        end
        WRITE_ADDR: begin
          if (awvalid && awready) begin
            aw_done = 1;
            awvalid <= 1'b0;
          end
          if (wvalid && wready) begin
            w_done = 1;
            wvalid <= 1'b0;
          end
          if (aw_done && w_done) begin
            bready <= 1'b1;
            state <= WRITE_RESP;
          end
        end
        WRITE_RESP:
        if (bvalid && bready) begin
          if (bresp != CW_AXI_RESP_OKAY)
            error($sformatf("write %h BRESP %0d", requests[0].addr, bresp));
          bready <= 1'b0;
          complete('0);
        end
        READ_ADDR:
        if (arvalid && arready) begin
          arvalid <= 1'b0;
          rready <= 1'b1;
          state <= READ_DATA;
        end
        default:
        if (rvalid && rready) begin
          if (rresp != CW_AXI_RESP_OKAY)
            error($sformatf("read %h RRESP %0d", requests[0].addr, rresp));
          rready <= 1'b0;
          complete(rdata);
        end
      endcase
    end
  end

  initial begin
    cycle = 0;
    errors = 0;
    issued = 0;
    completed = 0;
    state = IDLE;
    wait_cycles = 0;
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
