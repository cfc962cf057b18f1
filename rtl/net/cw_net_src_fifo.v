// Egress source intake

module cw_net_src_fifo (
    clk,
    rst_n,
    s_valid,
    s_ready,
    s_data,
    s_head,
    s_tail,
    s_abort,
    m_valid,
    m_pop,
    m_beat,
    head_blocked,
    packet_open
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire s_valid;
  output wire s_ready;
  input wire [CW_BEAT_W-1:0] s_data;
  input wire s_head;
  input wire s_tail;
  input wire s_abort;

  output wire m_valid;
  input wire m_pop;
  output wire [CW_NET_BEAT_W-1:0] m_beat;

  input wire head_blocked;
  output wire packet_open;

  localparam integer DEPTH = 3;
  localparam integer COUNT_W = $clog2(DEPTH + 1);

  reg                second_beat_reg;
  wire               second_beat_next;
  reg                open_reg;
  wire               room;
  wire [COUNT_W-1:0] count;
  wire               push;
  wire               fifo_ready;

  // Take a flit only with room
  assign room = (count < DEPTH[COUNT_W-1:0] - 1'b1);

  // Hold a new packet back while another source of the VC has one open. Its predecessor then
  // drains first, and a packet waits for about one foreign packet at most.
  assign s_ready = rst_n && (second_beat_reg || (room && (open_reg || !head_blocked)));
  assign push = s_valid && s_ready;

  // Track the flit phase
  assign second_beat_next = push ? !second_beat_reg : second_beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      second_beat_reg <= 1'b0;
    end else begin
      second_beat_reg <= second_beat_next;
    end
  end

  // Track open packets
  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
    end else if (push) begin
      open_reg <= !(s_tail || s_abort);
    end
  end

  assign packet_open = open_reg;

  // Hold beats for the arbiter
  cw_fifo #(
      .WIDTH(CW_NET_BEAT_W),
      .DEPTH(DEPTH),
      .CNT_W(COUNT_W)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push),
      .s_ready(fifo_ready),
      .s_data ({s_abort, s_tail, s_head, s_data}),
      .m_valid(m_valid),
      .m_ready(m_pop),
      .m_data (m_beat),
      .count  (count)
  );

  // The reservation above keeps the FIFO from filling on a second beat.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_fifo_ready = fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
