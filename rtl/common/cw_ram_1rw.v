// Single-port RAM wrapper

module cw_ram_1rw #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    clk,
    en,
    wr,
    addr,
    wr_data,
    rd_data
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire en;
  input wire wr;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wr_data;
  output wire [WIDTH-1:0] rd_data;

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (en && wr) begin
      mem_reg[addr] <= wr_data;
    end
  end

  always @(posedge clk) begin
    if (en && !wr) begin
      rd_data_reg <= mem_reg[addr];
    end
  end

  assign rd_data = rd_data_reg;

endmodule
