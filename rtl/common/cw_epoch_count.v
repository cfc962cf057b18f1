// Open work count per epoch

module cw_epoch_count #(
    parameter integer COUNT_W = 8
) (
    clk,
    rst_n,
    charge_valid,
    charge_epoch,
    extra_valid,
    extra_epoch,
    reply_valid,
    reply_epoch,
    taken_valid,
    taken_epoch,
    inb_open,
    open0,
    open1
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  // Units opened
  input wire charge_valid;
  input wire charge_epoch;
  input wire extra_valid;
  input wire extra_epoch;

  // Units closed
  input wire reply_valid;
  input wire reply_epoch;
  input wire taken_valid;
  input wire taken_epoch;

  output wire [CW_INB_EPOCHS-1:0] inb_open;

  output wire [COUNT_W-1:0] open0;
  output wire [COUNT_W-1:0] open1;

  // Zero to two units per epoch and cycle
  localparam integer STEP_W = 2;

  // Count open units per epoch
  reg [COUNT_W-1:0] count0_reg;
  reg [COUNT_W-1:0] count1_reg;

  wire [STEP_W-1:0] add0 = {1'b0, charge_valid && !charge_epoch} + {1'b0, extra_valid && !extra_epoch};
  wire [STEP_W-1:0] add1 = {1'b0, charge_valid && charge_epoch} + {1'b0, extra_valid && extra_epoch};
  wire [STEP_W-1:0] sub0 = {1'b0, reply_valid && !reply_epoch} + {1'b0, taken_valid && !taken_epoch};
  wire [STEP_W-1:0] sub1 = {1'b0, reply_valid && reply_epoch} + {1'b0, taken_valid && taken_epoch};

  always @(posedge clk) begin
    if (!rst_n) begin
      count0_reg <= {COUNT_W{1'b0}};
      count1_reg <= {COUNT_W{1'b0}};
    end else begin
      count0_reg <= count0_reg + {{(COUNT_W - STEP_W) {1'b0}}, add0} - {{(COUNT_W - STEP_W) {1'b0}}, sub0};
      count1_reg <= count1_reg + {{(COUNT_W - STEP_W) {1'b0}}, add1} - {{(COUNT_W - STEP_W) {1'b0}}, sub1};
    end
  end

  assign inb_open = {count1_reg != {COUNT_W{1'b0}}, count0_reg != {COUNT_W{1'b0}}};
  assign open0 = count0_reg;
  assign open1 = count1_reg;

endmodule
