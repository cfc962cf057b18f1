// Translation epoch proof harness

module cw_tlb_inv_fv (
    clk,
    rst_n,
    s_inv_valid,
    s_inv_kind,
    s_inv_ctx,
    sweep_read,
    sweep_cleared,
    sweep_cleared_set,
    lookup_charge,
    walk_charge,
    walk_release,
    walk_release_epoch,
    s_rel_valid,
    s_rel_epoch
);

  `include "cw_rma_defs.vh"

  localparam integer CHARGE_W = 16;
  localparam integer OPEN_W = 3;

  input wire clk;
  input wire rst_n;
  input wire s_inv_valid;
  input wire [CW_INV_KIND_W-1:0] s_inv_kind;
  input wire [CW_CTX_W-1:0] s_inv_ctx;
  input wire sweep_read;
  input wire sweep_cleared;
  input wire [CW_TLB_SET_W-1:0] sweep_cleared_set;
  input wire lookup_charge;
  input wire walk_charge;
  input wire walk_release;
  input wire walk_release_epoch;
  input wire [CW_TLB_CLIENTS-1:0] s_rel_valid;
  input wire [CW_TLB_CLIENTS-1:0] s_rel_epoch;

  wire inv_busy;
  wire inv_done;
  wire page_read;
  wire clear_all;
  wire mark_stale;
  wire sweep_want;
  wire [CW_TLB_SET_W-1:0] sweep_set;
  wire [CW_CTX_W-1:0] sweep_ctx;
  wire epoch;
  wire old_epoch;
  wire [CHARGE_W-1:0] count0;
  wire [CHARGE_W-1:0] count1;

  cw_tlb_inv u_inv (
      .clk(clk),
      .rst_n(rst_n),
      .s_inv_valid(s_inv_valid),
      .s_inv_kind(s_inv_kind),
      .s_inv_ctx(s_inv_ctx),
      .inv_busy(inv_busy),
      .inv_done(inv_done),
      .page_read(page_read),
      .clear_all(clear_all),
      .mark_stale(mark_stale),
      .sweep_want(sweep_want),
      .sweep_set(sweep_set),
      .sweep_ctx(sweep_ctx),
      .sweep_read(sweep_read),
      .sweep_cleared(sweep_cleared),
      .sweep_cleared_set(sweep_cleared_set),
      .epoch(epoch),
      .old_epoch(old_epoch),
      .lookup_charge(lookup_charge),
      .walk_charge(walk_charge),
      .walk_release(walk_release),
      .walk_release_epoch(walk_release_epoch),
      .s_rel_valid(s_rel_valid),
      .s_rel_epoch(s_rel_epoch),
      .count0(count0),
      .count1(count1)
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

  // Count the open lookups and walks of each epoch. A lookup is released by its client and a walk
  // by its return, each with the epoch it was charged to.
  reg [OPEN_W-1:0] lookups0_reg;
  reg [OPEN_W-1:0] lookups1_reg;
  reg [OPEN_W-1:0] walks0_reg;
  reg [OPEN_W-1:0] walks1_reg;
  reg [OPEN_W-1:0] lookups0_next;
  reg [OPEN_W-1:0] lookups1_next;
  integer client;

  always @* begin
    lookups0_next = lookups0_reg + {{(OPEN_W - 1) {1'b0}}, lookup_charge && !epoch};
    lookups1_next = lookups1_reg + {{(OPEN_W - 1) {1'b0}}, lookup_charge && epoch};
    for (client = 0; client < CW_TLB_CLIENTS; client = client + 1) begin
      if (s_rel_valid[client]) begin
        if (s_rel_epoch[client]) begin
          lookups1_next = lookups1_next - 1'b1;
        end else begin
          lookups0_next = lookups0_next - 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lookups0_reg <= {OPEN_W{1'b0}};
      lookups1_reg <= {OPEN_W{1'b0}};
      walks0_reg   <= {OPEN_W{1'b0}};
      walks1_reg   <= {OPEN_W{1'b0}};
    end else begin
      lookups0_reg <= lookups0_next;
      lookups1_reg <= lookups1_next;
      walks0_reg <= walks0_reg + {{(OPEN_W - 1) {1'b0}}, walk_charge && !epoch} -
          {{(OPEN_W - 1) {1'b0}}, walk_release && !walk_release_epoch};
      walks1_reg <= walks1_reg + {{(OPEN_W - 1) {1'b0}}, walk_charge && epoch} -
          {{(OPEN_W - 1) {1'b0}}, walk_release && walk_release_epoch};
    end
  end

  // Release only open work, keep the counts small, and sweep sets in order
  always @* begin
    if (rst_n) begin
      assume (!lookups0_next[OPEN_W-1] && !lookups1_next[OPEN_W-1]);
      assume (walks0_reg != {OPEN_W{1'b1}} && walks1_reg != {OPEN_W{1'b1}});
      assume (!walk_release || (walk_release_epoch ? (walks1_reg != {OPEN_W{1'b0}}) :
                                                     (walks0_reg != {OPEN_W{1'b0}})));
      assume (!sweep_read || sweep_want);
      assume (!sweep_cleared || (sweep_cleared_set == sweep_set));
    end
  end

  // Tie the unit's counts to the harness's own, which the proof would otherwise have to find
  always @* begin
    if (rst_n) begin
      assert (count0 == {{(CHARGE_W - OPEN_W) {1'b0}}, lookups0_reg} +
              {{(CHARGE_W - OPEN_W) {1'b0}}, walks0_reg});
      assert (count1 == {{(CHARGE_W - OPEN_W) {1'b0}}, lookups1_reg} +
              {{(CHARGE_W - OPEN_W) {1'b0}}, walks1_reg});
    end
  end

endmodule
