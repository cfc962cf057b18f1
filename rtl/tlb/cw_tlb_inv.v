// Translation invalidation and epochs

module cw_tlb_inv (
    clk,
    rst_n,
    s_inv_valid,
    s_inv_kind,
    s_inv_ctx,
    inv_busy,
    inv_done,
    page_read,
    clear_all,
    mark_stale,
    sweep_want,
    sweep_set,
    sweep_ctx,
    sweep_read,
    sweep_cleared,
    sweep_cleared_set,
    epoch,
    old_epoch,
    lookup_charge,
    walk_charge,
    walk_release,
    walk_release_epoch,
    s_rel_valid,
    s_rel_epoch,
    count0,
    count1
);

  `include "cw_rma_defs.vh"

  localparam integer CHARGE_W = 16;
  localparam integer SWEEP_W = CW_TLB_SET_W + 1;
  localparam integer EPOCHS = 2;
  localparam integer PHASE_W = 2;
  localparam [PHASE_W-1:0] PHASE_IDLE = 2'd0;
  localparam [PHASE_W-1:0] PHASE_SWEEP = 2'd1;
  localparam [PHASE_W-1:0] PHASE_DRAIN = 2'd2;

  input wire clk;
  input wire rst_n;

  // Command and completion
  input wire s_inv_valid;
  input wire [CW_INV_KIND_W-1:0] s_inv_kind;
  input wire [CW_CTX_W-1:0] s_inv_ctx;
  output wire inv_busy;
  output wire inv_done;

  // Array and walk actions
  output wire page_read;
  output wire clear_all;
  output wire mark_stale;
  output wire sweep_want;
  output wire [CW_TLB_SET_W-1:0] sweep_set;
  output wire [CW_CTX_W-1:0] sweep_ctx;
  input wire sweep_read;
  input wire sweep_cleared;
  input wire [CW_TLB_SET_W-1:0] sweep_cleared_set;

  // Epoch charges
  output wire epoch;
  output wire old_epoch;
  input wire lookup_charge;
  input wire walk_charge;
  input wire walk_release;
  input wire walk_release_epoch;
  input wire [CW_TLB_CLIENTS-1:0] s_rel_valid;
  input wire [CW_TLB_CLIENTS-1:0] s_rel_epoch;
  output wire [CHARGE_W-1:0] count0;
  output wire [CHARGE_W-1:0] count1;

  reg [PHASE_W-1:0] phase_reg;
  reg epoch_reg;
  reg old_epoch_reg;
  reg done_reg;
  reg [SWEEP_W-1:0] sweep_next_reg;
  reg [CW_CTX_W-1:0] sweep_ctx_reg;
  reg [CHARGE_W-1:0] count_reg[0:EPOCHS-1];

  // Decode the command
  // A reserved kind clears everything.
  wire command = s_inv_valid && (phase_reg == PHASE_IDLE);
  wire kind_page = (s_inv_kind == CW_INV_PAGE);
  wire kind_ctx = (s_inv_kind == CW_INV_CTX);

  assign page_read  = command && kind_page;
  assign clear_all  = command && !kind_page && !kind_ctx;
  assign mark_stale = command;

  // Sweep one set per read
  wire [CW_TLB_SET_W-1:0] last_set = {CW_TLB_SET_W{1'b1}};
  wire sweep_end = sweep_cleared && (sweep_cleared_set == last_set);

  assign sweep_want = (phase_reg == PHASE_SWEEP) && !sweep_next_reg[CW_TLB_SET_W];
  assign sweep_set  = sweep_next_reg[0+:CW_TLB_SET_W];
  assign sweep_ctx  = sweep_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_next_reg <= {SWEEP_W{1'b0}};
      sweep_ctx_reg  <= {CW_CTX_W{1'b0}};
    end else if (command && kind_ctx) begin
      sweep_next_reg <= {SWEEP_W{1'b0}};
      sweep_ctx_reg  <= s_inv_ctx;
    end else if (sweep_read) begin
      sweep_next_reg <= sweep_next_reg + 1'b1;
    end
  end

  // Phase, epoch flip and completion
  wire flip = (command && !kind_ctx) || ((phase_reg == PHASE_SWEEP) && sweep_end);
  wire drained = (phase_reg == PHASE_DRAIN) && (count_reg[old_epoch_reg] == {CHARGE_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg     <= PHASE_IDLE;
      epoch_reg     <= 1'b0;
      old_epoch_reg <= 1'b0;
      done_reg      <= 1'b0;
    end else begin
      done_reg <= drained;
      if (flip) begin
        epoch_reg <= !epoch_reg;
      end
      if (command) begin
        old_epoch_reg <= epoch_reg;
        phase_reg     <= kind_ctx ? PHASE_SWEEP : PHASE_DRAIN;
      end else if (phase_reg == PHASE_SWEEP && sweep_end) begin
        phase_reg <= PHASE_DRAIN;
      end else if (drained) begin
        phase_reg <= PHASE_IDLE;
      end
    end
  end

  assign inv_busy  = (phase_reg != PHASE_IDLE);
  assign inv_done  = done_reg;
  assign epoch     = epoch_reg;
  assign old_epoch = old_epoch_reg;

  // Charge counters per epoch
  // Each counter takes one add of the summed change.
  localparam integer DELTA_W = 4;
  reg [DELTA_W-1:0] delta[0:EPOCHS-1];
  reg [CHARGE_W-1:0] count_next[0:EPOCHS-1];
  integer side;
  integer client;

  always @* begin
    for (side = 0; side < EPOCHS; side = side + 1) begin
      delta[side] = {DELTA_W{1'b0}};
      if (lookup_charge && epoch_reg == side[0]) begin
        delta[side] = delta[side] + 1'b1;
      end
      if (walk_charge && epoch_reg == side[0]) begin
        delta[side] = delta[side] + 1'b1;
      end
      if (walk_release && walk_release_epoch == side[0]) begin
        delta[side] = delta[side] - 1'b1;
      end
      for (client = 0; client < CW_TLB_CLIENTS; client = client + 1) begin
        if (s_rel_valid[client] && s_rel_epoch[client] == side[0]) begin
          delta[side] = delta[side] - 1'b1;
        end
      end
      count_next[side] = count_reg[side] + {{(CHARGE_W - DELTA_W) {delta[side][DELTA_W-1]}}, delta[side]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg[0] <= {CHARGE_W{1'b0}};
      count_reg[1] <= {CHARGE_W{1'b0}};
    end else begin
      count_reg[0] <= count_next[0];
      count_reg[1] <= count_next[1];
    end
  end

  assign count0 = count_reg[0];
  assign count1 = count_reg[1];

endmodule
