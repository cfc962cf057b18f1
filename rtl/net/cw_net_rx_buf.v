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
  localparam integer OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam integer FLAG_W = 3;

  reg  [       ADDR_W-1:0] wr_ptr_reg;
  reg  [       ADDR_W-1:0] rd_ptr_reg;
  reg  [         ADDR_W:0] count_reg;
  reg  [         ADDR_W:0] count_next;
  reg                      read_pending_reg;

  wire                     read;
  wire [    CW_BEAT_W-1:0] ram_data;
  wire [       FLAG_W-1:0] ram_flags;
  wire [  OUT_COUNT_W-1:0] out_count;
  wire                     out_ready;
  wire [CW_NET_BEAT_W-1:0] out_beat;
  wire                     out_valid;

  // Store beats without backpressure
  // The partner holds a credit for each one.
  cw_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(CW_BEAT_W)
  ) u_data_ram (
      .clk    (clk),
      .wr_en  (s_valid),
      .wr_addr(wr_ptr_reg),
      .wr_data(s_data),
      .rd_en  (read),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_data)
  );

  cw_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(FLAG_W)
  ) u_flag_ram (
      .clk    (clk),
      .wr_en  (s_valid),
      .wr_addr(wr_ptr_reg),
      .wr_data({s_abort, s_tail, s_head}),
      .rd_en  (read),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_flags)
  );

  // Read ahead while there is room
  assign read = (count_reg != {(ADDR_W + 1) {1'b0}}) &&
                ({1'b0, out_count} + {{OUT_COUNT_W{1'b0}}, read_pending_reg} < OUT_DEPTH[OUT_COUNT_W:0]);

  // Free a flit on its second beat
  assign flit_free = read && rd_ptr_reg[0];

  always @(*) begin
    count_next = count_reg;
    if (s_valid && !read) begin
      count_next = count_reg + 1'b1;
    end else if (!s_valid && read) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg       <= {ADDR_W{1'b0}};
      rd_ptr_reg       <= {ADDR_W{1'b0}};
      count_reg        <= {(ADDR_W + 1) {1'b0}};
      read_pending_reg <= 1'b0;
    end else begin
      if (s_valid) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (read) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      count_reg        <= count_next;
      read_pending_reg <= read;
    end
  end

  // Stage beats for the consumer
  cw_fifo #(
      .WIDTH(CW_NET_BEAT_W),
      .DEPTH(OUT_DEPTH),
      .CNT_W(OUT_COUNT_W)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(read_pending_reg),
      .s_ready(out_ready),
      .s_data ({ram_flags, ram_data}),
      .m_valid(out_valid),
      .m_ready(m_ready),
      .m_data (out_beat),
      .count  (out_count)
  );

  // Gate the flags so they are known while empty
  assign m_valid   = out_valid;
  assign m_data    = out_beat[CW_BEAT_W-1:0];
  assign m_head    = out_valid && out_beat[CW_BEAT_W];
  assign m_tail    = out_valid && out_beat[CW_BEAT_W+1];
  assign m_abort   = out_valid && out_beat[CW_BEAT_W+2];
  assign occupancy = count_reg;

  // The read condition above keeps the output stage from overflowing.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_out_ready = out_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
