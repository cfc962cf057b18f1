// Network port cover points

module cw_net_cov #(
    parameter int CREDIT_W = 7
) (
    clk,
    rst_n,
    req_credit,
    rsp_credit,
    s_req_valid,
    s_cmp_valid,
    s_rsp_valid
);

  input logic clk;
  input logic rst_n;
  input logic [CREDIT_W-1:0] req_credit;
  input logic [CREDIT_W-1:0] rsp_credit;
  input logic s_req_valid;
  input logic s_cmp_valid;
  input logic s_rsp_valid;

  default clocking cb @(posedge clk);
  endclocking

  // Egress credits run out with a packet waiting
  zero_credit_request_vc: cover property (disable iff (!rst_n) req_credit == '0 && s_req_valid);
  zero_credit_response_vc: cover property (disable iff (!rst_n)
      rsp_credit == '0 && (s_cmp_valid || s_rsp_valid));

endmodule

bind cw_net cw_net_cov #(
    .CREDIT_W(CREDIT_W)
) u_cov_net (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_credit (req_credit),
    .rsp_credit (rsp_credit),
    .s_req_valid(s_req_valid),
    .s_cmp_valid(s_cmp_valid),
    .s_rsp_valid(s_rsp_valid)
);
