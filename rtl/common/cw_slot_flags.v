// Burst slot flags

module cw_slot_flags #(
    parameter integer SLOTS = 32,
    parameter integer FILL_W = 3,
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
    failed
);

  `include "cw_rma_defs.vh"

  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer USED_W = $clog2(SLOTS + 1);

  input wire clk;
  input wire rst_n;

  // Slots handed out in ring order
  input wire alloc;
  input wire [FILL_W-1:0] alloc_beat;
  output wire [SLOT_W-1:0] alloc_id;
  output wire full;
  input wire free;
  input wire [SLOT_W-1:0] free_id;

  // Returning beats
  input wire land_valid;
  input wire [SLOT_W-1:0] land_slot;
  input wire land_last;
  input wire land_error;
  output wire [FILL_W-1:0] land_beat;

  output wire [SLOTS*FILL_W-1:0] fill;
  output wire [SLOTS-1:0] busy;
  output wire [SLOTS-1:0] landed;
  output wire [SLOTS-1:0] failed;

  reg [SLOT_W-1:0] alloc_ptr_reg;
  reg [USED_W-1:0] used_reg;
  reg [FILL_W-1:0] fill_reg      [0:SLOTS-1];
  reg [ SLOTS-1:0] landed_reg;
  reg [ SLOTS-1:0] failed_reg;

  // Hand out the next slot
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr_reg <= {SLOT_W{1'b0}};
    end else if (alloc) begin
      alloc_ptr_reg <= alloc_ptr_reg + 1'b1;
    end
  end

  // Count slots in use
  // The slot after the last one handed out is free, because slots are freed in ring order.
  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg <= {USED_W{1'b0}};
    end else if (alloc && !free) begin
      used_reg <= used_reg + 1'b1;
    end else if (free && !alloc) begin
      used_reg <= used_reg - 1'b1;
    end
  end

  // Track slot fill positions
  always @(posedge clk) begin : fill_update
    integer slot;
    if (!rst_n) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        fill_reg[slot] <= {FILL_W{1'b0}};
      end
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (alloc && (alloc_ptr_reg == slot[SLOT_W-1:0])) begin
          fill_reg[slot] <= alloc_beat;
        end else if (land_valid && (land_slot == slot[SLOT_W-1:0])) begin
          fill_reg[slot] <= fill_reg[slot] + 1'b1;
        end
      end
    end
  end

  genvar fill_slot;
  generate
    for (fill_slot = 0; fill_slot < SLOTS; fill_slot = fill_slot + 1) begin : g_fill
      assign fill[fill_slot*FILL_W+:FILL_W] = fill_reg[fill_slot];
    end
  endgenerate

  // Mark landed and failed bursts
  // With busy flags kept, a slot handed out in the cycle of a landing beat for it takes the
  // allocation and drops the beat's flags.
  always @(posedge clk) begin : flag_update
    integer slot;
    if (!rst_n) begin
      landed_reg <= {SLOTS{1'b0}};
      failed_reg <= {SLOTS{1'b0}};
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (free && (free_id == slot[SLOT_W-1:0])) begin
          landed_reg[slot] <= 1'b0;
          failed_reg[slot] <= 1'b0;
        end else if (land_valid && (land_slot == slot[SLOT_W-1:0]) &&
                     !((TRACK_BUSY != 0) && alloc && (alloc_ptr_reg == slot[SLOT_W-1:0]))) begin
          if (land_last) begin
            landed_reg[slot] <= 1'b1;
          end
          if (land_error) begin
            failed_reg[slot] <= 1'b1;
          end
        end
      end
    end
  end

  // Mark slots in use
  generate
    if (TRACK_BUSY != 0) begin : g_busy
      reg [SLOTS-1:0] busy_reg;

      always @(posedge clk) begin : busy_update
        integer slot;
        if (!rst_n) begin
          busy_reg <= {SLOTS{1'b0}};
        end else begin
          for (slot = 0; slot < SLOTS; slot = slot + 1) begin
            if (free && (free_id == slot[SLOT_W-1:0])) begin
              busy_reg[slot] <= 1'b0;
            end else if (alloc && (alloc_ptr_reg == slot[SLOT_W-1:0])) begin
              busy_reg[slot] <= 1'b1;
            end
          end
        end
      end

      assign busy = busy_reg;
    end else begin : g_no_busy
      assign busy = {SLOTS{1'b0}};
    end
  endgenerate

  assign alloc_id  = alloc_ptr_reg;
  assign full      = (used_reg == SLOTS[USED_W-1:0]);
  assign land_beat = fill_reg[land_slot];
  assign landed    = landed_reg;
  assign failed    = failed_reg;

endmodule
