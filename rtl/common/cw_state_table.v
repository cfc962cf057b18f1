// Per-context state table

module cw_state_table #(
    parameter integer DEPTH   = 256,
    parameter integer WIDTH   = 32,
    parameter integer INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    clk,
    rst_n,
    rd_valid,
    rd_index,
    ex_valid,
    ex_index,
    ex_state,
    ex_new_state,
    wb_valid,
    wb_index,
    wb_state
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  // Read stage
  input wire rd_valid;
  input wire [INDEX_W-1:0] rd_index;

  // Execute stage
  output wire ex_valid;
  output wire [INDEX_W-1:0] ex_index;
  output wire [WIDTH-1:0] ex_state;
  input wire [WIDTH-1:0] ex_new_state;

  // Write-back stage
  output wire wb_valid;
  output wire [INDEX_W-1:0] wb_index;
  output wire [WIDTH-1:0] wb_state;

  // Execute stage registers
  reg ex_valid_reg;
  reg [INDEX_W-1:0] ex_index_reg;
  reg ex_known_reg;
  reg ex_fwd_wb_reg;
  reg ex_fwd_last_reg;

  // Write-back stage registers
  reg wb_valid_reg;
  reg [INDEX_W-1:0] wb_index_reg;
  reg [WIDTH-1:0] wb_state_reg;

  // Last written word
  reg [WIDTH-1:0] last_state_reg;

  // Entries written since reset
  reg [DEPTH-1:0] known_reg;

  // State RAM
  wire [WIDTH-1:0] ram_rd_data;

  cw_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(INDEX_W)
  ) u_state (
      .clk    (clk),
      .wr_en  (wb_valid_reg),
      .wr_addr(wb_index_reg),
      .wr_data(wb_state_reg),
      .rd_en  (rd_valid),
      .rd_addr(rd_index),
      .rd_data(ram_rd_data)
  );

  // Read stage, pick the forwarding source
  // The operation in execute writes back next cycle, and the one in write-back writes the
  // RAM in this cycle, too late for this read.
  always @(posedge clk) begin
    if (!rst_n) begin
      ex_valid_reg <= 1'b0;
    end else begin
      ex_valid_reg <= rd_valid;
    end
  end

  always @(posedge clk) begin
    if (rd_valid) begin
      ex_index_reg    <= rd_index;
      ex_known_reg    <= known_reg[rd_index];
      ex_fwd_wb_reg   <= ex_valid_reg && (ex_index_reg == rd_index);
      ex_fwd_last_reg <= wb_valid_reg && (wb_index_reg == rd_index);
    end
  end

  // Execute stage: current state
  wire [WIDTH-1:0] ram_state = ex_known_reg ? ram_rd_data : {WIDTH{1'b0}};

  assign ex_state = ex_fwd_wb_reg ? wb_state_reg : ex_fwd_last_reg ? last_state_reg : ram_state;

  // Write-back stage
  always @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_reg <= 1'b0;
    end else begin
      wb_valid_reg <= ex_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (ex_valid_reg) begin
      wb_index_reg <= ex_index_reg;
      wb_state_reg <= ex_new_state;
    end
  end

  always @(posedge clk) begin
    if (wb_valid_reg) begin
      last_state_reg <= wb_state_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      known_reg <= {DEPTH{1'b0}};
    end else if (wb_valid_reg) begin
      known_reg[wb_index_reg] <= 1'b1;
    end
  end

  assign ex_valid = ex_valid_reg;
  assign ex_index = ex_index_reg;
  assign wb_valid = wb_valid_reg;
  assign wb_index = wb_index_reg;
  assign wb_state = wb_state_reg;

endmodule
