// Responder atomic cover points

module cw_rsp_cov #(
    parameter int CLIENTS = 2
) (
    clk,
    rst_n,
    in_valid_reg,
    lookup_hit,
    calc_valid_reg,
    calc_cas,
    calc_err_reg,
    calc_write,
    cw_awvalid,
    cw_awblock
);

  input logic clk;
  input logic rst_n;
  input logic in_valid_reg;
  input logic lookup_hit;
  input logic calc_valid_reg;
  input logic calc_cas;
  input logic calc_err_reg;
  input logic calc_write;
  input logic [CLIENTS-1:0] cw_awvalid;
  input logic [CLIENTS-1:0] cw_awblock;

  default clocking cb @(posedge clk);
  endclocking

  // Hazard table and write gate
  hazard_hit: cover property (disable iff (!rst_n) in_valid_reg && lookup_hit);
  write_gate_holds: cover property (disable iff (!rst_n) (cw_awvalid & cw_awblock) != '0);

  // Compare-and-swap results
  cas_success: cover property (disable iff (!rst_n)
      calc_valid_reg && calc_cas && !calc_err_reg && calc_write);
  cas_failure: cover property (disable iff (!rst_n)
      calc_valid_reg && calc_cas && !calc_err_reg && !calc_write);

endmodule

bind cw_rsp_amo cw_rsp_cov #(
    .CLIENTS(CW_RSP_CMP_CLIENTS)
) u_cov_rsp (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid_reg  (in_valid_reg),
    .lookup_hit    (lookup_hit),
    .calc_valid_reg(calc_valid_reg),
    .calc_cas      (calc_cas),
    .calc_err_reg  (calc_err_reg),
    .calc_write    (calc_write),
    .cw_awvalid    (cw_awvalid),
    .cw_awblock    (cw_awblock)
);
