// One-read one-write RAM from ASAP7 register-file macros

module cw_ram_1r1w_tiled #(
    parameter integer DEPTH  = 512,
    parameter integer WIDTH  = 164,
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

  // Pick the macro by depth
  localparam integer MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam integer MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer PAD_W = COLS * MACRO_WIDTH;
  localparam integer ROW_ADDR_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;
  localparam [PAD_W-1:0] WRITE_MASK = {PAD_W{1'b1}} >> (PAD_W - WIDTH);

  // Split row and word
  wire [MACRO_ADDR_W-1:0] wr_word;
  wire [MACRO_ADDR_W-1:0] rd_word;
  wire [  ROW_ADDR_W-1:0] wr_row;
  wire [  ROW_ADDR_W-1:0] rd_row;

  generate
    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign wr_word = wr_addr[MACRO_ADDR_W-1:0];
      assign rd_word = rd_addr[MACRO_ADDR_W-1:0];
      assign wr_row  = wr_addr[ADDR_W-1:MACRO_ADDR_W];
      assign rd_row  = rd_addr[ADDR_W-1:MACRO_ADDR_W];
    end else if (ADDR_W == MACRO_ADDR_W) begin : g_full_row
      assign wr_word = wr_addr;
      assign rd_word = rd_addr;
      assign wr_row  = 1'b0;
      assign rd_row  = 1'b0;
    end else begin : g_short_row
      assign wr_word = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
      assign rd_word = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      assign wr_row  = 1'b0;
      assign rd_row  = 1'b0;
    end
  endgenerate

  // Pad write data
  wire [PAD_W-1:0] wr_data_pad;

  generate
    if (PAD_W > WIDTH) begin : g_pad
      assign wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
    end else begin : g_no_pad
      assign wr_data_pad = wr_data;
    end
  endgenerate

  // Remember the row being read
  reg [ROW_ADDR_W-1:0] rd_row_reg;

  always @(posedge clk) begin
    if (rd_en) begin
      rd_row_reg <= rd_row;
    end
  end

  // Macro array
  wire [ROWS*PAD_W-1:0] row_data;

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire row_wr_en = wr_en && (wr_row == row[ROW_ADDR_W-1:0]);
      wire row_rd_en = rd_en && (rd_row == row[ROW_ADDR_W-1:0]);

      for (col = 0; col < COLS; col = col + 1) begin : g_col
        if (MACRO_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_word),
              .rdata_out(row_data[row*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (row_wr_en),
              .waddr_in (wr_word),
              .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (WRITE_MASK[col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_word),
              .rdata_out(row_data[row*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (row_wr_en),
              .waddr_in (wr_word),
              .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (WRITE_MASK[col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_word),
              .rdata_out(row_data[row*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (row_wr_en),
              .waddr_in (wr_word),
              .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (WRITE_MASK[col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  endgenerate

  // Select the row read last
  reg [PAD_W-1:0] rd_data_pad;
  integer row_index;

  always @* begin
    rd_data_pad = {PAD_W{1'b0}};
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin
      if (rd_row_reg == row_index[ROW_ADDR_W-1:0]) begin
        rd_data_pad = row_data[row_index*PAD_W+:PAD_W];
      end
    end
  end

  // The pad columns of the last macro are unwritten and are dropped here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAD_W-1:0] rd_data_all = rd_data_pad;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_data = rd_data_all[WIDTH-1:0];

endmodule
