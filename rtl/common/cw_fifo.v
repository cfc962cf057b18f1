// Flop FIFO

module cw_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4,
    parameter integer CNT_W = $clog2(DEPTH + 1)
) (
    clk,
    rst_n,
    s_valid,
    s_ready,
    s_data,
    m_valid,
    m_ready,
    m_data,
    count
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

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg  [WIDTH-1:0] data_reg                  [0:DEPTH-1];
  reg  [PTR_W-1:0] wr_ptr_reg;
  reg  [PTR_W-1:0] rd_ptr_reg;
  reg  [CNT_W-1:0] count_reg;

  wire             push = s_valid && s_ready;
  wire             pop = m_valid && m_ready;

  assign s_ready = (count_reg != DEPTH[CNT_W-1:0]);
  assign m_valid = (count_reg != {CNT_W{1'b0}});
  assign m_data  = data_reg[rd_ptr_reg];
  assign count   = count_reg;

  // Advance a pointer
  `include "cw_fifo_ptr.vh"

  // Store
  // Clear the entries in reset although nothing reads them before a push. Synthesis merges
  // the reset into cones that read the head entry, and an unknown entry would keep the count
  // unknown in gate-level simulation.
  integer entry;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        data_reg[entry] <= {WIDTH{1'b0}};
      end
    end else if (push) begin
      data_reg[wr_ptr_reg] <= s_data;
    end
  end

  // Pointers and count
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= next_ptr(wr_ptr_reg);
      end
      if (pop) begin
        rd_ptr_reg <= next_ptr(rd_ptr_reg);
      end
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

endmodule
