// RAM FIFO

module cw_ram_fifo #(
    parameter integer WIDTH    = 8,
    parameter integer DEPTH    = 64,
    parameter integer CNT_W    = $clog2(DEPTH + 1),
    parameter integer PREFETCH = 3,
    parameter integer BYPASS   = 0,
    parameter integer SIDE_W   = 0
) (
    clk,
    rst_n,
    s_valid,
    s_ready,
    s_data,
    m_valid,
    m_ready,
    m_data,
    count,
    ram_read
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire s_valid;
  output wire s_ready;
  input wire [WIDTH-1:0] s_data;
  output wire m_valid;
  input wire m_ready;
  output wire [WIDTH-1:0] m_data;
  output wire [CNT_W-1:0] count;
  output wire ram_read;

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer RAM_W = WIDTH - SIDE_W;
  localparam integer SLOTS = (PREFETCH > 0) ? PREFETCH : 1;

  // RAM pointers and word count
  reg  [PTR_W-1:0] wr_ptr_reg;
  reg  [PTR_W-1:0] rd_ptr_reg;
  reg  [CNT_W-1:0] count_reg;
  reg  [CNT_W-1:0] count_next;

  // Output slots (slot 0 is the head)
  reg  [SLOTS-1:0] slot_valid_reg;
  reg  [WIDTH-1:0] slot_data_reg             [0:SLOTS-1];

  wire             bypass;
  wire             read;
  wire [WIDTH-1:0] ram_data;

  wire             push = s_valid && s_ready;
  wire             write = push && !bypass;

  // Count only the words in the RAM and report each read, as a writer that holds credits for RAM
  // places needs. The output stage holds up to PREFETCH more entries (one when PREFETCH is 0).
  assign s_ready  = (count_reg != DEPTH[CNT_W-1:0]);
  assign count    = count_reg;
  assign ram_read = read;

  // Advance a RAM pointer
  `include "cw_fifo_ptr.vh"

  // Store entries
  cw_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (write),
      .wr_addr(wr_ptr_reg),
      .wr_data(s_data[RAM_W-1:0]),
      .rd_en  (read),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_data[RAM_W-1:0])
  );

  // Keep the top SIDE_W bits in a RAM of their own, so that a few flag bits beside a wide word
  // stay in flops and add no column of macros.
  generate
    if (SIDE_W > 0) begin : g_side
      cw_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(SIDE_W)
      ) u_side_ram (
          .clk    (clk),
          .wr_en  (write),
          .wr_addr(wr_ptr_reg),
          .wr_data(s_data[WIDTH-1:RAM_W]),
          .rd_en  (read),
          .rd_addr(rd_ptr_reg),
          .rd_data(ram_data[WIDTH-1:RAM_W])
      );
    end
  endgenerate

  // Count the words in the RAM
  always @(*) begin
    count_next = count_reg;
    if (write && !read) begin
      count_next = count_reg + 1'b1;
    end else if (!write && read) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
    end else begin
      if (write) begin
        wr_ptr_reg <= next_ptr(wr_ptr_reg);
      end
      if (read) begin
        rd_ptr_reg <= next_ptr(rd_ptr_reg);
      end
      count_reg <= count_next;
    end
  end

  // Output stage
  generate
    if (PREFETCH == 0) begin : g_head
      // Hold a head read from the RAM in the RAM's read register and read the next word on the
      // pop, so a word needs a cycle less through the RAM. Slot 0 holds only bypassed entries.
      reg  head_from_ram_reg;

      wire head_free = !slot_valid_reg[0] || m_ready;

      assign read = (count_reg != {CNT_W{1'b0}}) && head_free;
      assign bypass = (BYPASS != 0) && s_valid && (count_reg == {CNT_W{1'b0}}) && head_free;
      assign m_valid = slot_valid_reg[0];
      assign m_data = head_from_ram_reg ? ram_data : slot_data_reg[0];

      always @(posedge clk) begin
        if (!rst_n) begin
          slot_valid_reg    <= 1'b0;
          head_from_ram_reg <= 1'b0;
        end else if (read || bypass) begin
          slot_valid_reg    <= 1'b1;
          head_from_ram_reg <= read;
        end else if (m_ready) begin
          slot_valid_reg <= 1'b0;
        end
      end

      // Load a bypassed head, cleared in reset like the slots below
      always @(posedge clk) begin
        if (!rst_n) begin
          slot_data_reg[0] <= {WIDTH{1'b0}};
        end else if (bypass) begin
          slot_data_reg[0] <= s_data;
        end
      end
    end else begin : g_prefetch
      // Read ahead whenever the slots will have room for the word, counting the read in flight,
      // so that a read never waits on m_ready. Three slots keep one word a cycle flowing.
      localparam integer NEXT_LAST = (SLOTS > 1) ? SLOTS - 2 : 0;

      reg read_pending_reg;
      reg [SLOTS-1:0] slot_valid_next;
      reg [SLOTS-1:0] shifted_valid;
      reg [WIDTH-1:0] slot_data_next[0:SLOTS-1];

      wire pop = slot_valid_reg[0] && m_ready;
      wire slot_room = read_pending_reg ? ((SLOTS > 1) && !slot_valid_reg[NEXT_LAST]) :
          !slot_valid_reg[SLOTS-1];
      wire arrive = read_pending_reg || bypass;
      wire [WIDTH-1:0] arrive_data = read_pending_reg ? ram_data : s_data;

      // Skip the RAM when nothing older waits
      assign bypass = (BYPASS != 0) && s_valid && (count_reg == {CNT_W{1'b0}}) &&
          !read_pending_reg && !slot_valid_reg[SLOTS-1];
      assign read = (count_reg != {CNT_W{1'b0}}) && slot_room;
      assign m_valid = slot_valid_reg[0];
      assign m_data = slot_data_reg[0];

      // Shift on pop, fill the lowest
      integer i;
      always @(*) begin
        shifted_valid   = pop ? (slot_valid_reg >> 1) : slot_valid_reg;
        slot_valid_next = shifted_valid;
        for (i = 0; i < SLOTS; i = i + 1) begin
          if (pop && (i < SLOTS - 1)) begin
            slot_data_next[i] = slot_data_reg[(i<SLOTS-1)?i+1 : i];
          end else begin
            slot_data_next[i] = slot_data_reg[i];
          end
          if (arrive && !shifted_valid[i] && ((i == 0) || shifted_valid[(i>0)?i-1 : 0])) begin
            slot_data_next[i]  = arrive_data;
            slot_valid_next[i] = 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          read_pending_reg <= 1'b0;
          slot_valid_reg   <= {SLOTS{1'b0}};
        end else begin
          read_pending_reg <= read;
          slot_valid_reg   <= slot_valid_next;
        end
      end

      // Clear the slots in reset as cw_fifo does, so that no unknown entry reaches the cones that
      // synthesis merges with the head in gate-level simulation.
      integer k;
      always @(posedge clk) begin
        for (k = 0; k < SLOTS; k = k + 1) begin
          if (!rst_n) begin
            slot_data_reg[k] <= {WIDTH{1'b0}};
          end else begin
            slot_data_reg[k] <= slot_data_next[k];
          end
        end
      end
    end
  endgenerate

endmodule
