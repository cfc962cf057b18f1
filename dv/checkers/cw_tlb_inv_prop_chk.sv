// Translation epoch properties

module cw_tlb_inv_prop_chk #(
    parameter integer CLIENTS = 4
) (
    clk,
    rst_n,
    s_inv_valid,
    inv_busy,
    inv_done,
    epoch,
    lookup_charge,
    walk_charge,
    walk_release,
    walk_release_epoch,
    s_rel_valid,
    s_rel_epoch
);

  `include "cw_rma_defs.vh"

  localparam integer HELD_W = 16;

  input wire clk;
  input wire rst_n;
  input wire s_inv_valid;
  input wire inv_busy;
  input wire inv_done;
  input wire epoch;
  input wire lookup_charge;
  input wire walk_charge;
  input wire walk_release;
  input wire walk_release_epoch;
  input wire [CLIENTS-1:0] s_rel_valid;
  input wire [CLIENTS-1:0] s_rel_epoch;

  // Count the lookups and walks charged and not yet released, per epoch
  reg [HELD_W-1:0] held0_reg;
  reg [HELD_W-1:0] held1_reg;
  reg [HELD_W-1:0] held0_next;
  reg [HELD_W-1:0] held1_next;
  reg inv_epoch_reg;
  integer client;

  always @* begin
    held0_next = held0_reg;
    held1_next = held1_reg;
    if (lookup_charge) begin
      if (epoch) begin
        held1_next = held1_next + 1'b1;
      end else begin
        held0_next = held0_next + 1'b1;
      end
    end
    if (walk_charge) begin
      if (epoch) begin
        held1_next = held1_next + 1'b1;
      end else begin
        held0_next = held0_next + 1'b1;
      end
    end
    if (walk_release) begin
      if (walk_release_epoch) begin
        held1_next = held1_next - 1'b1;
      end else begin
        held0_next = held0_next - 1'b1;
      end
    end
    for (client = 0; client < CLIENTS; client = client + 1) begin
      if (s_rel_valid[client]) begin
        if (s_rel_epoch[client]) begin
          held1_next = held1_next - 1'b1;
        end else begin
          held0_next = held0_next - 1'b1;
        end
      end
    end
  end

  // Record the epoch in force when a command starts
  always @(posedge clk) begin
    if (!rst_n) begin
      held0_reg     <= {HELD_W{1'b0}};
      held1_reg     <= {HELD_W{1'b0}};
      inv_epoch_reg <= 1'b0;
    end else begin
      held0_reg <= held0_next;
      held1_reg <= held1_next;
      if (s_inv_valid && !inv_busy) begin
        inv_epoch_reg <= epoch;
      end
    end
  end

  wire old_held = inv_epoch_reg ? (held1_reg != {HELD_W{1'b0}}) : (held0_reg != {HELD_W{1'b0}});

`ifdef FORMAL
  // Check that an invalidation completes with nothing of its old epoch held
  tlb_inv_drained :
  assert property (@(posedge clk) !rst_n || !inv_done || !old_held);

  // Check that new work goes to the new epoch by the time the invalidation completes
  tlb_inv_flipped :
  assert property (@(posedge clk) !rst_n || !inv_done || (epoch != inv_epoch_reg));
`else
  // Check that an invalidation completes with nothing of its old epoch held
  tlb_inv_drained :
  assert property (@(posedge clk) disable iff (!rst_n) inv_done |-> !old_held);

  // Check that new work goes to the new epoch by the time the invalidation completes
  tlb_inv_flipped :
  assert property (@(posedge clk) disable iff (!rst_n) inv_done |-> epoch != inv_epoch_reg);
`endif

endmodule

bind cw_tlb_inv cw_tlb_inv_prop_chk #(
    .CLIENTS(CW_TLB_CLIENTS)
) u_cw_tlb_inv_prop_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_inv_valid       (s_inv_valid),
    .inv_busy          (inv_busy),
    .inv_done          (inv_done),
    .epoch             (epoch),
    .lookup_charge     (lookup_charge),
    .walk_charge       (walk_charge),
    .walk_release      (walk_release),
    .walk_release_epoch(walk_release_epoch),
    .s_rel_valid       (s_rel_valid),
    .s_rel_epoch       (s_rel_epoch)
);
