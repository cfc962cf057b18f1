// Notification request sink

module cw_req_ntf_sink
  import cw_req_tb_pkg::*;
(
    input wire clk,
    input wire rst_n,

    input  wire          ntf_valid,
    output logic         ntf_ready,
    input  wire  [  7:0] ntf_ctx,
    input  wire          ntf_irq,
    input  wire  [127:0] ntf_entry
);

  int ready_percent = 100;
  longint taken = 0;

  bit was_stalled = 0;
  logic [136:0] stalled_request;

  always @(posedge clk) begin
    if (!rst_n) begin
      ntf_ready <= 1'b0;
      was_stalled = 0;
    end else begin
      // Check that a refused request is held unchanged
      if (was_stalled && !ntf_valid)
        report_error("notification request withdrawn before it was taken");
      if (was_stalled && ntf_valid && {ntf_ctx, ntf_irq, ntf_entry} !== stalled_request)
        report_error("notification request changed while refused");
      if (ntf_valid && ntf_ready) taken++;
      was_stalled = ntf_valid && !ntf_ready;
      stalled_request = {ntf_ctx, ntf_irq, ntf_entry};
      ntf_ready <= chance(ready_percent);
    end
  end

endmodule
