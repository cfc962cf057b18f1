// Command queue

module cw_cmdq #(
    parameter integer DEPTH = 512
) (
    clk,
    rst_n,
    s_reserve,
    s_release,
    s_space,
    s_space_send,
    s_cmd_valid,
    s_cmd_data,
    m_cmd_valid,
    m_cmd_ready,
    m_cmd_data
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  // Slot reservation and push
  input wire [2:0] s_reserve;
  input wire [2:0] s_release;
  output wire s_space;
  output wire s_space_send;
  input wire s_cmd_valid;
  input wire [CW_CQ_W-1:0] s_cmd_data;

  // Pop
  output wire m_cmd_valid;
  input wire m_cmd_ready;
  output wire [CW_CQ_W-1:0] m_cmd_data;

  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam integer SEND_ROOM = CW_SEND_ENTRIES - 1;
  localparam [CNT_W-1:0] SEND_LIMIT = DEPTH[CNT_W-1:0] - SEND_ROOM[CNT_W-1:0];

  // Three output slots let a RAM read issue every cycle without looking at m_cmd_ready.
  localparam integer SLOTS = 3;

  // Reserved and stored entries
  reg  [CNT_W-1:0] used_reg;
  reg  [CNT_W-1:0] used_next;
  reg              space_reg;
  reg              space_send_reg;

  wire             pop = m_cmd_valid && m_cmd_ready;

  assign s_space = space_reg;
  assign s_space_send = space_send_reg;

  // Store commands
  // A command that finds the queue empty goes straight to the output slots. The reservations
  // keep the FIFO from filling, so its ready and level are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  cw_ram_fifo #(
      .WIDTH   (CW_CQ_W),
      .DEPTH   (DEPTH),
      .CNT_W   (CNT_W),
      .PREFETCH(SLOTS),
      .BYPASS  (1)
  ) u_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (s_cmd_valid),
      .s_ready (),
      .s_data  (s_cmd_data),
      .m_valid (m_cmd_valid),
      .m_ready (m_cmd_ready),
      .m_data  (m_cmd_data),
      .count   (),
      .ram_read()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Count reservations and entries
  always @* begin
    used_next = used_reg;
    used_next = used_next + {{(CNT_W - 3) {1'b0}}, s_reserve} - {{(CNT_W - 3) {1'b0}}, s_release};
    if (pop) begin
      used_next = used_next - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg       <= {CNT_W{1'b0}};
      space_reg      <= 1'b0;
      space_send_reg <= 1'b0;
    end else begin
      used_reg       <= used_next;
      space_reg      <= (used_next < DEPTH[CNT_W-1:0]);
      space_send_reg <= (used_next <= SEND_LIMIT);
    end
  end

endmodule
