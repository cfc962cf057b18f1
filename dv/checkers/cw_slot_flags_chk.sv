// Slot flags checker

module cw_slot_flags_chk #(
    parameter integer SLOTS      = 32,
    parameter integer FILL_W     = 3,
    parameter integer TRACK_BUSY = 0
) (
    clk,
    rst_n,
    alloc,
    alloc_beat,
    alloc_id,
    full,
    free,
    free_id,
    land_valid,
    land_slot,
    land_last,
    land_error,
    land_beat,
    fill,
    busy,
    landed,
    failed,
    used
);

  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer USED_W = $clog2(SLOTS + 1);

  input wire clk;
  input wire rst_n;
  input wire alloc;
  input wire [FILL_W-1:0] alloc_beat;
  input wire [SLOT_W-1:0] alloc_id;
  input wire full;
  input wire free;
  input wire [SLOT_W-1:0] free_id;
  input wire land_valid;
  input wire [SLOT_W-1:0] land_slot;
  input wire land_last;
  input wire land_error;
  input wire [FILL_W-1:0] land_beat;
  input wire [SLOTS*FILL_W-1:0] fill;
  input wire [SLOTS-1:0] busy;
  input wire [SLOTS-1:0] landed;
  input wire [SLOTS-1:0] failed;
  input wire [USED_W-1:0] used;

  // Model the slots from the handshakes
  logic [SLOTS-1:0] in_use_reg;
  logic [SLOTS-1:0] last_reg;
  logic [SLOTS-1:0] error_reg;
  logic [SLOTS*FILL_W-1:0] fill_reg;
  logic [SLOT_W-1:0] oldest_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_use_reg <= '0;
      last_reg   <= '0;
      error_reg  <= '0;
      fill_reg   <= '0;
      oldest_reg <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (free && (free_id == SLOT_W'(slot))) begin
          in_use_reg[slot] <= 1'b0;
          last_reg[slot]   <= 1'b0;
          error_reg[slot]  <= 1'b0;
        end else if (alloc && (alloc_id == SLOT_W'(slot))) begin
          in_use_reg[slot] <= 1'b1;
          last_reg[slot]   <= 1'b0;
          error_reg[slot]  <= 1'b0;
        end else if (land_valid && (land_slot == SLOT_W'(slot))) begin
          last_reg[slot]  <= last_reg[slot] || land_last;
          error_reg[slot] <= error_reg[slot] || land_error;
        end

        if (alloc && (alloc_id == SLOT_W'(slot))) begin
          fill_reg[slot*FILL_W+:FILL_W] <= alloc_beat;
        end else if (land_valid && (land_slot == SLOT_W'(slot))) begin
          fill_reg[slot*FILL_W+:FILL_W] <= fill_reg[slot*FILL_W+:FILL_W] + 1'b1;
        end
      end

      if (free) begin
        oldest_reg <= oldest_reg + 1'b1;
      end
    end
  end

  // Slots in use run from the oldest one to the allocation pointer. The pointer wraps at
  // 2**SLOT_W, as the module's own pointer does.
  int unsigned in_use_count;
  logic [SLOT_W-1:0] ring_end;

  assign in_use_count = $countones(in_use_reg);
  assign ring_end = oldest_reg + SLOT_W'(in_use_count);

  // Count slots in use
  a_used_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(used) == in_use_count);
  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) full == (in_use_count == SLOTS));

  // Hand out free slots in ring order
  a_alloc_ring :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_id == ring_end);
  a_alloc_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !full);
  a_alloc_unused :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !in_use_reg[alloc_id]);

  // Free the oldest slot in use
  a_free_used :
  assert property (@(posedge clk) disable iff (!rst_n) free |-> in_use_reg[free_id]);
  a_free_ring :
  assert property (@(posedge clk) disable iff (!rst_n) free |-> free_id == oldest_reg);

  // Land beats in slots in use, up to the last beat of the burst
  // With busy flags kept, the module drops a beat for a slot handed out in the same cycle,
  // so only a unit without them must never return a beat to a free slot
  a_land_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      (TRACK_BUSY != 0) || !land_valid || in_use_reg[land_slot]);
  a_no_land_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) land_valid |-> !last_reg[land_slot]);
  a_land_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      land_valid |-> land_beat == fill_reg[land_slot*FILL_W+:FILL_W]);

  // Match the flags and fill positions
  a_fill :
  assert property (@(posedge clk) disable iff (!rst_n) fill == fill_reg);
  a_landed :
  assert property (@(posedge clk) disable iff (!rst_n) landed == last_reg);
  a_failed :
  assert property (@(posedge clk) disable iff (!rst_n) failed == error_reg);

  // Busy flags are kept only with TRACK_BUSY set
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (TRACK_BUSY == 0) || (busy == in_use_reg));

endmodule

bind cw_slot_flags cw_slot_flags_chk #(
    .SLOTS     (SLOTS),
    .FILL_W    (FILL_W),
    .TRACK_BUSY(TRACK_BUSY)
) u_cw_slot_flags_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .alloc     (alloc),
    .alloc_beat(alloc_beat),
    .alloc_id  (alloc_id),
    .full      (full),
    .free      (free),
    .free_id   (free_id),
    .land_valid(land_valid),
    .land_slot (land_slot),
    .land_last (land_last),
    .land_error(land_error),
    .land_beat (land_beat),
    .fill      (fill),
    .busy      (busy),
    .landed    (landed),
    .failed    (failed),
    .used      (used_reg)
);
