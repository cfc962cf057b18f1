// Translation return buffer

module cw_tlb_rbuf #(
    parameter integer DEPTH = 8
) (
    clk,
    rst_n,
    alloc,
    alloc_ctx,
    alloc_read,
    alloc_write,
    alloc_epoch,
    alloc_slot,
    space,
    resolve,
    resolve_slot,
    resolve_wait,
    resolve_walk,
    resolve_frame,
    resolve_fault,
    ret_valid,
    ret_walk,
    ret_tte,
    ret_error,
    m_res_valid,
    m_res_ready,
    m_res_frame,
    m_res_fault,
    m_res_epoch,
    count
);

  `include "cw_rma_defs.vh"

  localparam integer SLOT_W = $clog2(DEPTH);
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam integer WALK_W = $clog2(CW_TLB_WALKS);
  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] ST_LOOKUP = 2'd0;
  localparam [STATE_W-1:0] ST_WAIT = 2'd1;
  localparam [STATE_W-1:0] ST_READY = 2'd2;

  input wire clk;
  input wire rst_n;

  // Allocation at the lookup handshake
  input wire alloc;
  input wire [CW_CTX_W-1:0] alloc_ctx;
  input wire alloc_read;
  input wire alloc_write;
  input wire alloc_epoch;
  output wire [SLOT_W-1:0] alloc_slot;
  output wire space;

  // Compare stage outcome
  input wire resolve;
  input wire [SLOT_W-1:0] resolve_slot;
  input wire resolve_wait;
  input wire [WALK_W-1:0] resolve_walk;
  input wire [CW_FRAME_W-1:0] resolve_frame;
  input wire resolve_fault;

  // Walk return
  input wire ret_valid;
  input wire [WALK_W-1:0] ret_walk;
  input wire [CW_TTE_W-1:0] ret_tte;
  input wire ret_error;

  // Results in request order
  output wire m_res_valid;
  input wire m_res_ready;
  output wire [CW_FRAME_W-1:0] m_res_frame;
  output wire m_res_fault;
  output wire m_res_epoch;
  output wire [COUNT_W-1:0] count;

  // Results leave in order but are filled out of order, so this is not a plain FIFO.
  reg     [   STATE_W-1:0] state_reg                        [0:DEPTH-1];
  reg     [    WALK_W-1:0] walk_reg                         [0:DEPTH-1];
  reg                      epoch_reg                        [0:DEPTH-1];
  reg     [  CW_CTX_W-1:0] ctx_reg                          [0:DEPTH-1];
  reg                      read_reg                         [0:DEPTH-1];
  reg                      write_reg                        [0:DEPTH-1];
  reg     [CW_FRAME_W-1:0] frame_reg                        [0:DEPTH-1];
  reg                      fault_reg                        [0:DEPTH-1];
  reg     [    SLOT_W-1:0] head_reg;
  reg     [    SLOT_W-1:0] tail_reg;
  reg     [   COUNT_W-1:0] count_reg;

  wire                     pop = m_res_valid && m_res_ready;
  integer                  slot;

  assign alloc_slot  = tail_reg;
  assign space       = (count_reg != DEPTH[COUNT_W-1:0]);
  assign count       = count_reg;
  assign m_res_valid = (count_reg != {COUNT_W{1'b0}}) && (state_reg[head_reg] == ST_READY);
  assign m_res_frame = frame_reg[head_reg];
  assign m_res_fault = fault_reg[head_reg];
  assign m_res_epoch = epoch_reg[head_reg];

  // Check a returned entry
  function walk_fault;
    input [CW_TTE_W-1:0] tte;
    input error;
    input [CW_CTX_W-1:0] ctx;
    input need_read;
    input need_write;
    begin
      walk_fault = error || !tte[CW_TTE_VALID_BIT] ||
          (tte[CW_TTE_OWNER_LSB+:CW_CTX_W] != ctx) ||
          (need_read && !tte[CW_TTE_READ_BIT]) || (need_write && !tte[CW_TTE_WRITE_BIT]);
    end
  endfunction

  // Entry state
  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        state_reg[slot] <= ST_LOOKUP;
        walk_reg[slot]  <= {WALK_W{1'b0}};
        epoch_reg[slot] <= 1'b0;
        fault_reg[slot] <= 1'b0;
        frame_reg[slot] <= {CW_FRAME_W{1'b0}};
      end
    end else begin
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        if (alloc && tail_reg == slot[SLOT_W-1:0]) begin
          state_reg[slot] <= ST_LOOKUP;
          epoch_reg[slot] <= alloc_epoch;
        end else if (resolve && resolve_slot == slot[SLOT_W-1:0]) begin
          state_reg[slot] <= resolve_wait ? ST_WAIT : ST_READY;
          walk_reg[slot]  <= resolve_walk;
          frame_reg[slot] <= resolve_fault ? {CW_FRAME_W{1'b0}} : resolve_frame;
          fault_reg[slot] <= resolve_fault;
        end else if (ret_valid && state_reg[slot] == ST_WAIT && walk_reg[slot] == ret_walk) begin
          state_reg[slot] <= ST_READY;
          fault_reg[slot] <= walk_fault(
              ret_tte, ret_error, ctx_reg[slot], read_reg[slot], write_reg[slot]
          );
          if (walk_fault(ret_tte, ret_error, ctx_reg[slot], read_reg[slot], write_reg[slot])) begin
            frame_reg[slot] <= {CW_FRAME_W{1'b0}};
          end else begin
            frame_reg[slot] <= ret_tte[CW_TTE_FRAME_LSB+:CW_FRAME_W];
          end
        end
      end
    end
  end

  // Request fields
  always @(posedge clk) begin
    if (alloc) begin
      ctx_reg[tail_reg]   <= alloc_ctx;
      read_reg[tail_reg]  <= alloc_read;
      write_reg[tail_reg] <= alloc_write;
    end
  end

  // Pointers and count
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {SLOT_W{1'b0}};
      tail_reg  <= {SLOT_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (alloc) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (pop) begin
        head_reg <= head_reg + 1'b1;
      end
      if (alloc && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !alloc) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

endmodule
