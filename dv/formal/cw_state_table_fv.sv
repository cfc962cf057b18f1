// State table proof harness

module cw_state_table_fv (
    clk,
    rst_n,
    rd_valid,
    rd_index,
    ex_new_state
);

  localparam integer DEPTH = 4;
  localparam integer WIDTH = 3;
  localparam integer INDEX_W = 2;

  input wire clk;
  input wire rst_n;
  input wire rd_valid;
  input wire [INDEX_W-1:0] rd_index;
  input wire [WIDTH-1:0] ex_new_state;

  wire ex_valid;
  wire [INDEX_W-1:0] ex_index;
  wire [WIDTH-1:0] ex_state;
  wire wb_valid;
  wire [INDEX_W-1:0] wb_index;
  wire [WIDTH-1:0] wb_state;

  cw_state_table #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_valid    (rd_valid),
      .rd_index    (rd_index),
      .ex_valid    (ex_valid),
      .ex_index    (ex_index),
      .ex_state    (ex_state),
      .ex_new_state(ex_new_state),
      .wb_valid    (wb_valid),
      .wb_index    (wb_index),
      .wb_state    (wb_state)
  );

  // Start in reset
  reg start_reg = 1'b1;

  always @(posedge clk) begin
    start_reg <= 1'b0;
  end

  always @* begin
    if (start_reg) begin
      assume (!rst_n);
    end
  end

endmodule
