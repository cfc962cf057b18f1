// Completer RAM queue

module cw_cmp_queue #(
    parameter integer WIDTH   = 44,
    parameter integer DEPTH   = 64,
    parameter integer COUNT_W = $clog2(DEPTH) + 1
) (
    clk,
    rst_n,
    push,
    push_data,
    full,
    head_valid,
    pop,
    head_data,
    count
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire push;
  input wire [WIDTH-1:0] push_data;
  output wire full;

  output wire head_valid;
  input wire pop;
  output wire [WIDTH-1:0] head_data;

  output wire [COUNT_W-1:0] count;

  wire ready;

  // An empty queue fills the head register directly to make a push visible in the next cycle.
  /* verilator lint_off PINCONNECTEMPTY */
  cw_ram_fifo #(
      .WIDTH   (WIDTH),
      .DEPTH   (DEPTH),
      .CNT_W   (COUNT_W),
      .PREFETCH(0),
      .BYPASS  (1)
  ) u_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (push),
      .s_ready (ready),
      .s_data  (push_data),
      .m_valid (head_valid),
      .m_ready (pop),
      .m_data  (head_data),
      .count   (count),
      .ram_read()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign full = !ready;

endmodule
