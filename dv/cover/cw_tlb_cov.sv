// Translation unit cover points

module cw_tlb_cov #(
    parameter int WALKS = 8
) (
    clk,
    rst_n,
    hit,
    miss,
    join_hit,
    walk_busy,
    ret_valid,
    ret_fault,
    s_inv_valid,
    s_inv_kind
);

  `include "cw_rma_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic hit;
  input logic miss;
  input logic join_hit;
  input logic [WALKS-1:0] walk_busy;
  input logic ret_valid;
  input logic ret_fault;
  input logic s_inv_valid;
  input logic [CW_INV_KIND_W-1:0] s_inv_kind;

  default clocking cb @(posedge clk);
  endclocking

  // Lookups
  tlb_hit: cover property (disable iff (!rst_n) hit);
  tlb_miss: cover property (disable iff (!rst_n) miss && !join_hit);
  tlb_join: cover property (disable iff (!rst_n) miss && join_hit);
  tlb_hit_under_miss: cover property (disable iff (!rst_n) hit && walk_busy != '0);

  // Walks
  walk_fault: cover property (disable iff (!rst_n) ret_valid && ret_fault);
  eight_walks: cover property (disable iff (!rst_n) &walk_busy);

  // Invalidations
  invalidate_page: cover property (disable iff (!rst_n) s_inv_valid && s_inv_kind == CW_INV_PAGE);
  invalidate_context: cover property (disable iff (!rst_n) s_inv_valid && s_inv_kind == CW_INV_CTX);
  invalidate_all: cover property (disable iff (!rst_n) s_inv_valid && s_inv_kind == CW_INV_ALL);

endmodule

bind cw_tlb cw_tlb_cov #(
    .WALKS(CW_TLB_WALKS)
) u_cov_tlb (
    .clk        (clk),
    .rst_n      (rst_n),
    .hit        (hit),
    .miss       (miss),
    .join_hit   (join_hit),
    .walk_busy  (walk_busy),
    .ret_valid  (ret_valid),
    .ret_fault  (ret_fault),
    .s_inv_valid(s_inv_valid),
    .s_inv_kind (s_inv_kind)
);
