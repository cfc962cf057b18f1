// Completer retire properties

module cw_cmp_slot_prop_chk #(
    parameter integer SLOTS = 64,
    parameter integer SLOT_W = 6,
    parameter integer B_FIFO_DEPTH = 64
) (
    clk,
    rst_n,
    alloc,
    slot_next,
    issue_valid,
    issue_slot,
    s_wr_bvalid,
    b_slot,
    retire_pick,
    retire_slot,
    ntf_load,
    mw_valid_reg,
    mw_busy_reg
);

  `include "cw_rma_defs.vh"

  localparam integer OUT_W = $clog2(B_FIFO_DEPTH + 1);

  input wire clk;
  input wire rst_n;
  input wire alloc;
  input wire [SLOT_W-1:0] slot_next;
  input wire issue_valid;
  input wire [SLOT_W-1:0] issue_slot;
  input wire s_wr_bvalid;
  input wire [SLOT_W-1:0] b_slot;
  input wire retire_pick;
  input wire [SLOT_W-1:0] retire_slot;
  input wire ntf_load;
  input wire mw_valid_reg;
  input wire mw_busy_reg;

  // Model the live slots in allocation order
  reg [SLOTS-1:0] live_reg;
  reg [SLOT_W-1:0] oldest_reg;

  // Count the open writes per slot. A B is charged to the slot at the head of the unit's own
  // AW-order queue, which is a plain flop FIFO.
  reg [OUT_W-1:0] open_reg[0:SLOTS-1];

  wire [OUT_W-1:0] retire_open = open_reg[retire_slot];
  wire retire_b = s_wr_bvalid && (b_slot == retire_slot);
  wire [OUT_W-1:0] retire_left = retire_open - {{(OUT_W - 1) {1'b0}}, retire_b};
  wire retire_live = live_reg[retire_slot];
  wire mw_end_window = mw_busy_reg && !mw_valid_reg;

  // Flag writes open on a slot that is no longer live
  reg free_busy;
  integer slot;

  always @* begin
    free_busy = 1'b0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (!live_reg[slot] && (open_reg[slot] != {OUT_W{1'b0}})) begin
        free_busy = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg   <= {SLOTS{1'b0}};
      oldest_reg <= {SLOT_W{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        open_reg[slot] <= {OUT_W{1'b0}};
      end
    end else begin
      if (retire_pick) begin
        live_reg[retire_slot] <= 1'b0;
        oldest_reg <= oldest_reg + 1'b1;
      end
      if (alloc) begin
        live_reg[slot_next] <= 1'b1;
      end
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        open_reg[slot] <= open_reg[slot] +
            {{(OUT_W - 1) {1'b0}}, issue_valid && (issue_slot == slot[SLOT_W-1:0])} -
            {{(OUT_W - 1) {1'b0}}, s_wr_bvalid && (b_slot == slot[SLOT_W-1:0])};
      end
    end
  end

`ifdef FORMAL
  // Check that slots retire oldest first, each after the B of its last write
  cmp_retire_order :
  assert property (@(posedge clk) !rst_n || !retire_pick ||
                   (retire_live && (retire_slot == oldest_reg)));
  cmp_retire_drained :
  assert property (@(posedge clk) !rst_n || !retire_pick || (retire_left == {OUT_W{1'b0}}));

  // Check that no older slot keeps a write open and no notification comes before a retire
  cmp_free_quiet :
  assert property (@(posedge clk) !rst_n || !free_busy);
  cmp_ntf_retired :
  assert property (@(posedge clk) !rst_n || !ntf_load || retire_pick || mw_end_window);
`else
  // Check that slots retire oldest first, each after the B of its last write
  cmp_retire_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_pick |-> retire_live && retire_slot == oldest_reg);
  cmp_retire_drained :
  assert property (@(posedge clk) disable iff (!rst_n) retire_pick |-> retire_left == '0);

  // Check that no older slot keeps a write open and no notification comes before a retire
  cmp_free_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !free_busy);
  cmp_ntf_retired :
  assert property (@(posedge clk) disable iff (!rst_n) ntf_load |-> retire_pick || mw_end_window);
`endif

endmodule

bind cw_cmp_slot cw_cmp_slot_prop_chk #(
    .SLOTS       (SLOTS),
    .SLOT_W      (SLOT_W),
    .B_FIFO_DEPTH(B_FIFO_DEPTH)
) u_cw_cmp_slot_prop_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .alloc       (alloc),
    .slot_next   (slot_next),
    .issue_valid (issue_valid),
    .issue_slot  (issue_slot),
    .s_wr_bvalid (s_wr_bvalid),
    .b_slot      (b_slot),
    .retire_pick (retire_pick),
    .retire_slot (retire_slot),
    .ntf_load    (ntf_load),
    .mw_valid_reg(mw_valid_reg),
    .mw_busy_reg (mw_busy_reg)
);
