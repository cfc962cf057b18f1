// Ingress flit buffer for one VC

module cw_net_rx_buf #(
    parameter integer FLITS  = 64,
    parameter integer DEPTH  = 2 * FLITS,
    parameter integer ADDR_W = $clog2(DEPTH)
) (
    clk,
    rst_n,
    s_valid,
    s_data,
    s_head,
    s_tail,
    s_abort,
    m_valid,
    m_ready,
    m_data,
    m_head,
    m_tail,
    m_abort,
    flit_free,
    occupancy
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire s_valid;
  input wire [CW_BEAT_W-1:0] s_data;
  input wire s_head;
  input wire s_tail;
  input wire s_abort;

  output wire m_valid;
  input wire m_ready;
  output wire [CW_BEAT_W-1:0] m_data;
  output wire m_head;
  output wire m_tail;
  output wire m_abort;

  output wire flit_free;
  output wire [ADDR_W:0] occupancy;

  localparam integer OUT_DEPTH = 3;
  localparam integer FLAG_W = 3;

  reg                      second_beat_reg;

  wire                     read;
  wire                     out_valid;
  wire [CW_NET_BEAT_W-1:0] out_beat;

  // Store beats without backpressure
  // The partner holds a credit for each one, so the FIFO's ready is left open.
  /* verilator lint_off PINCONNECTEMPTY */
  cw_ram_fifo #(
      .WIDTH   (CW_NET_BEAT_W),
      .DEPTH   (DEPTH),
      .CNT_W   (ADDR_W + 1),
      .PREFETCH(OUT_DEPTH),
      .SIDE_W  (FLAG_W)
  ) u_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (s_valid),
      .s_ready (),
      .s_data  ({s_abort, s_tail, s_head, s_data}),
      .m_valid (out_valid),
      .m_ready (m_ready),
      .m_data  (out_beat),
      .count   (occupancy),
      .ram_read(read)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Free a flit on its second beat
  always @(posedge clk) begin
    if (!rst_n) begin
      second_beat_reg <= 1'b0;
    end else if (read) begin
      second_beat_reg <= !second_beat_reg;
    end
  end

  assign flit_free = read && second_beat_reg;

  // Gate the flags so they are known while empty
  assign m_valid   = out_valid;
  assign m_data    = out_beat[CW_BEAT_W-1:0];
  assign m_head    = out_valid && out_beat[CW_BEAT_W];
  assign m_tail    = out_valid && out_beat[CW_BEAT_W+1];
  assign m_abort   = out_valid && out_beat[CW_BEAT_W+2];

endmodule
