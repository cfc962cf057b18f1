// Burst slot flags checker

module cw_slot_flags_chk #(
    parameter integer SLOTS = 32,
    parameter integer SLOT_W = 5,
    parameter integer USED_W = 6,
    parameter integer TRACK_BUSY = 0
) (
    clk,
    rst_n,
    alloc,
    full,
    free,
    free_id,
    land_valid,
    land_slot,
    busy,
    alloc_ptr_reg,
    used_reg
);

  input wire clk;
  input wire rst_n;
  input wire alloc;
  input wire full;
  input wire free;
  input wire [SLOT_W-1:0] free_id;
  // Each of these is read by one branch of TRACK_BUSY only
  /* verilator lint_off UNUSEDSIGNAL */
  input wire land_valid;
  input wire [SLOT_W-1:0] land_slot;
  input wire [SLOTS-1:0] busy;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SLOT_W-1:0] alloc_ptr_reg;
  input wire [USED_W-1:0] used_reg;

  logic [SLOTS-1:0] in_use;
  logic [SLOT_W-1:0] free_ptr;

  // Track slots in use from the handshakes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use   <= '0;
      free_ptr <= '0;
    end else begin
      if (free) begin
        in_use[free_id] <= 1'b0;
        free_ptr <= free_ptr + 1'b1;
      end
      if (alloc) begin
        in_use[alloc_ptr_reg] <= 1'b1;
      end
    end
  end

  // Count exactly the slots in use
  a_used_count :
  assert property (@(posedge clk) disable iff (!rst_n) used_reg == USED_W'($countones(in_use)));

  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) full == (used_reg == USED_W'(SLOTS)));

  // Hand out only a free slot
  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !full && !in_use[alloc_ptr_reg]);

  // Free only a slot in use, oldest first
  a_free_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) free |-> in_use[free_id]);

  a_free_order :
  assert property (@(posedge clk) disable iff (!rst_n) free |-> free_id == free_ptr);

  // Keep the busy flags equal to the slots in use
  generate
    if (TRACK_BUSY != 0) begin : g_busy
      a_busy_match :
      assert property (@(posedge clk) disable iff (!rst_n) busy == in_use);
    end else begin : g_no_busy
      // Land beats only in slots in use, because without busy flags nothing drops a stray beat
      a_land_in_use :
      assert property (@(posedge clk) disable iff (!rst_n) land_valid |-> in_use[land_slot]);
    end
  endgenerate

  // Leave reset empty
  a_reset_empty :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> (used_reg == '0) && (alloc_ptr_reg == '0) && !full);

endmodule

bind cw_slot_flags cw_slot_flags_chk #(
    .SLOTS     (SLOTS),
    .SLOT_W    (SLOT_W),
    .USED_W    (USED_W),
    .TRACK_BUSY(TRACK_BUSY)
) u_cw_slot_flags_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc        (alloc),
    .full         (full),
    .free         (free),
    .free_id      (free_id),
    .land_valid   (land_valid),
    .land_slot    (land_slot),
    .busy         (busy),
    .alloc_ptr_reg(alloc_ptr_reg),
    .used_reg     (used_reg)
);
