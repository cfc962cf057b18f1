// Round-robin arbiter

module cw_rr_arb #(
    parameter integer N = 4
) (
    clk,
    rst_n,
    req,
    advance,
    grant
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] req;
  input wire advance;
  output wire [N-1:0] grant;

  // Requesters above the last grant win first
  reg  [N-1:0] mask_reg;
  wire [N-1:0] req_masked = req & mask_reg;
  wire [N-1:0] grant_masked = req_masked & ~(req_masked - 1'b1);
  wire [N-1:0] grant_plain = req & ~(req - 1'b1);

  assign grant = (req_masked != {N{1'b0}}) ? grant_masked : grant_plain;

  // Move the mask past the grant
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else if (advance && (grant != {N{1'b0}})) begin
      mask_reg <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
