// Command queue

module cw_cmdq #(
    parameter integer DEPTH = 512
) (
    clk,
    rst_n,
    s_reserve,
    s_release,
    s_space,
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
  input wire s_reserve;
  input wire s_release;
  output wire s_space;
  input wire s_cmd_valid;
  input wire [CW_CQ_W-1:0] s_cmd_data;

  // Pop
  output wire m_cmd_valid;
  input wire m_cmd_ready;
  output wire [CW_CQ_W-1:0] m_cmd_data;

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer CNT_W = $clog2(DEPTH + 1);

  // Three output slots let a RAM read issue every cycle without looking at m_cmd_ready.
  // One slot drains, one receives the read data and one is spare.
  localparam integer SLOTS = 3;

  // Reserved and stored entries
  reg [CNT_W-1:0] used_reg;
  reg [CNT_W-1:0] used_next;
  reg space_reg;

  // RAM pointers
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [CNT_W-1:0] ram_count_reg;
  reg read_pending_reg;
  wire [CW_CQ_W-1:0] ram_rd_data;

  // Output slots (slot 0 is the head)
  reg [SLOTS-1:0] slot_valid_reg;
  reg [SLOTS-1:0] slot_valid_next;
  reg [CW_CQ_W-1:0] slot_data_reg[0:SLOTS-1];
  reg [CW_CQ_W-1:0] slot_data_next[0:SLOTS-1];
  reg [SLOTS-1:0] shifted_valid;

  wire pop = slot_valid_reg[0] && m_cmd_ready;

  // Skip the RAM when nothing older waits
  wire               bypass = s_cmd_valid && (ram_count_reg == {CNT_W{1'b0}}) &&
                              !read_pending_reg && !slot_valid_reg[SLOTS-1];
  wire ram_write = s_cmd_valid && !bypass;

  // Read only with slot room
  wire slots_room = read_pending_reg ? !slot_valid_reg[1] : !slot_valid_reg[2];
  wire ram_read = (ram_count_reg != {CNT_W{1'b0}}) && slots_room;

  wire arrive = read_pending_reg || bypass;
  wire [CW_CQ_W-1:0] arrive_data = read_pending_reg ? ram_rd_data : s_cmd_data;

  assign s_space     = space_reg;
  assign m_cmd_valid = slot_valid_reg[0];
  assign m_cmd_data  = slot_data_reg[0];

  // Advance a RAM pointer
  function [PTR_W-1:0] next_ptr;
    input [PTR_W-1:0] ptr;
    begin
      if (ptr == DEPTH[PTR_W-1:0] - 1'b1) begin
        next_ptr = {PTR_W{1'b0}};
      end else begin
        next_ptr = ptr + 1'b1;
      end
    end
  endfunction

  // Entry storage
  cw_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(CW_CQ_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(wr_ptr_reg),
      .wr_data(s_cmd_data),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_rd_data)
  );

  // Count reservations and entries
  always @* begin
    used_next = used_reg;
    if (s_reserve) begin
      used_next = used_next + 1'b1;
    end
    if (s_release) begin
      used_next = used_next - 1'b1;
    end
    if (pop) begin
      used_next = used_next - 1'b1;
    end
  end

  // Shift on pop, fill the lowest
  integer i;
  always @* begin
    shifted_valid   = pop ? (slot_valid_reg >> 1) : slot_valid_reg;
    slot_valid_next = shifted_valid;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (pop && (i < SLOTS - 1)) begin
        slot_data_next[i] = slot_data_reg[i+1];
      end else begin
        slot_data_next[i] = slot_data_reg[i];
      end
      if (arrive && !shifted_valid[i] && ((i == 0) || shifted_valid[(i>0)?i-1 : 0])) begin
        slot_data_next[i]  = arrive_data;
        slot_valid_next[i] = 1'b1;
      end
    end
  end

  // Update pointers and counts
  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg         <= {CNT_W{1'b0}};
      space_reg        <= 1'b0;
      wr_ptr_reg       <= {PTR_W{1'b0}};
      rd_ptr_reg       <= {PTR_W{1'b0}};
      ram_count_reg    <= {CNT_W{1'b0}};
      read_pending_reg <= 1'b0;
      slot_valid_reg   <= {SLOTS{1'b0}};
    end else begin
      used_reg         <= used_next;
      space_reg        <= (used_next < DEPTH[CNT_W-1:0]);
      read_pending_reg <= ram_read;
      slot_valid_reg   <= slot_valid_next;
      if (ram_write) begin
        wr_ptr_reg <= next_ptr(wr_ptr_reg);
      end
      if (ram_read) begin
        rd_ptr_reg <= next_ptr(rd_ptr_reg);
      end
      if (ram_write && !ram_read) begin
        ram_count_reg <= ram_count_reg + 1'b1;
      end else if (ram_read && !ram_write) begin
        ram_count_reg <= ram_count_reg - 1'b1;
      end
    end
  end

  // Load the slots
  integer k;
  always @(posedge clk) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      slot_data_reg[k] <= slot_data_next[k];
    end
  end

endmodule
