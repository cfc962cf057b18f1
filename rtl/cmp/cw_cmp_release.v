// Completer translation releases

module cw_cmp_release #(
    parameter integer COUNT_W = 8
) (
    clk,
    rst_n,
    first_valid,
    first_epoch,
    second_valid,
    second_epoch,
    m_rel_valid,
    m_rel_epoch,
    pending0,
    pending1
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  // Two release sources per cycle
  input wire first_valid;
  input wire first_epoch;
  input wire second_valid;
  input wire second_epoch;

  // Translation releases
  output wire m_rel_valid;
  output wire m_rel_epoch;

  // Pending releases per epoch
  output wire [COUNT_W-1:0] pending0;
  output wire [COUNT_W-1:0] pending1;

  localparam integer SOURCES = 2;
  localparam integer ADD_W = $clog2(SOURCES + 1);

  reg [COUNT_W-1:0] count0_reg;
  reg [COUNT_W-1:0] count1_reg;
  reg last_epoch_reg;

  // Alternate between epochs while both have releases pending. The old epoch then drains
  // while new work keeps releasing.
  wire want0 = (count0_reg != {COUNT_W{1'b0}});
  wire want1 = (count1_reg != {COUNT_W{1'b0}});
  wire send1 = want1 && (!want0 || !last_epoch_reg);
  wire send0 = want0 && !send1;

  wire [ADD_W-1:0] add0 = {1'b0, first_valid && !first_epoch} +
      {1'b0, second_valid && !second_epoch};
  wire [ADD_W-1:0] add1 = {1'b0, first_valid && first_epoch} + {1'b0, second_valid && second_epoch};

  always @(posedge clk) begin
    if (!rst_n) begin
      count0_reg <= {COUNT_W{1'b0}};
      count1_reg <= {COUNT_W{1'b0}};
      last_epoch_reg <= 1'b0;
    end else begin
      count0_reg <= count0_reg + {{(COUNT_W - ADD_W) {1'b0}}, add0} -
          {{(COUNT_W - 1) {1'b0}}, send0};
      count1_reg <= count1_reg + {{(COUNT_W - ADD_W) {1'b0}}, add1} -
          {{(COUNT_W - 1) {1'b0}}, send1};
      if (send0 || send1) begin
        last_epoch_reg <= send1;
      end
    end
  end

  assign m_rel_valid = (send0 || send1) && rst_n;
  assign m_rel_epoch = send1;
  assign pending0 = count0_reg;
  assign pending1 = count1_reg;

endmodule
