// One-read one-write RAM wrapper

module cw_ram_1r1w #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;

`ifdef CW_ASAP7_MACROS
  // Tile arrays of 4,096 bits and more from register-file macros
  localparam integer MACRO_MIN_BITS = 4096;
  localparam USE_MACROS = (DEPTH * WIDTH >= MACRO_MIN_BITS);
`else
  localparam USE_MACROS = 1'b0;
`endif

  generate
    if (USE_MACROS) begin : g_macro
      cw_ram_1r1w_tiled #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_tiled (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );
    end else begin : g_array
      // A read of the address being written returns the old word.
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
