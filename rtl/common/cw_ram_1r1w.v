// One-read one-write RAM wrapper

module cw_ram_1r1w #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 32,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data
);

  // Read data is registered; a read of the address written in the same
  // cycle returns the old word.
  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];

  always @(posedge clk) begin
    if (wr_en) begin
      mem_reg[wr_addr] <= wr_data;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem_reg[rd_addr];
    end
  end

endmodule
