// Completer RAM queue

module cw_cmp_queue #(
    parameter integer WIDTH   = 44,
    parameter integer DEPTH   = 64,
    parameter integer PTR_W   = $clog2(DEPTH),
    parameter integer COUNT_W = PTR_W + 1
) (
    clk,
    rst_n,
    push,
    push_data,
    full,
    head_valid,
    pop,
    head_data,
    count
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire push;
  input wire [WIDTH-1:0] push_data;
  output wire full;

  output wire head_valid;
  input wire pop;
  output wire [WIDTH-1:0] head_data;

  output wire [COUNT_W-1:0] count;

  // An empty queue fills the head register directly to make a push visible in the next cycle.
  reg  [COUNT_W-1:0] count_reg;
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg                head_valid_reg;
  reg                head_from_ram_reg;
  reg  [  WIDTH-1:0] head_data_reg;
  wire [  WIDTH-1:0] ram_data;

  wire               head_free = !head_valid_reg || pop;
  wire               fetch = (count_reg != {COUNT_W{1'b0}}) && head_free;
  wire               pass = push && (count_reg == {COUNT_W{1'b0}}) && head_free;
  wire               store = push && !pass;

  cw_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (store),
      .wr_addr(wr_ptr_reg),
      .wr_data(push_data),
      .rd_en  (fetch),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      head_valid_reg <= 1'b0;
      head_from_ram_reg <= 1'b0;
    end else begin
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, store} - {{(COUNT_W - 1) {1'b0}}, fetch};
      if (store) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (fetch) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end

      if (fetch || pass) begin
        head_valid_reg <= 1'b1;
        head_from_ram_reg <= fetch;
      end else if (pop) begin
        head_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pass) begin
      head_data_reg <= push_data;
    end
  end

  assign full = (count_reg == DEPTH[COUNT_W-1:0]);
  assign head_valid = head_valid_reg;
  assign head_data = head_from_ram_reg ? ram_data : head_data_reg;
  assign count = count_reg;

endmodule
