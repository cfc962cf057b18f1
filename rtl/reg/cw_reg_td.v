// Context teardown sequencer

module cw_reg_td (
    clk,
    rst_n,
    start,
    start_ctx,
    done_clear,
    busy,
    done,
    ctx,
    finish,
    inb_epoch,
    td_mark_valid,
    td_mark_ready,
    td_mark_ctx,
    td_marker_done,
    td_ctx,
    td_tags_clear,
    cmp_inb_open,
    rsp_inb_open,
    td_ntf_idle
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;

  // Command and status
  input wire start;
  input wire [CW_CTX_W-1:0] start_ctx;
  input wire done_clear;
  output wire busy;
  output wire done;
  output wire [CW_CTX_W-1:0] ctx;
  output wire finish;

  // Drain steps
  output wire inb_epoch;
  output wire td_mark_valid;
  input wire td_mark_ready;
  output wire [CW_CTX_W-1:0] td_mark_ctx;
  input wire td_marker_done;
  output wire [CW_CTX_W-1:0] td_ctx;
  input wire td_tags_clear;
  input wire [CW_INB_EPOCHS-1:0] cmp_inb_open;
  input wire [CW_INB_EPOCHS-1:0] rsp_inb_open;
  input wire td_ntf_idle;

  reg                 busy_reg;
  reg                 done_reg;
  reg  [CW_CTX_W-1:0] ctx_reg;
  reg                 epoch_reg;
  reg                 mark_reg;
  reg                 marker_reg;

  // Check the four drain conditions
  // The old epoch is the one not in force.
  wire                old_epoch = !epoch_reg;
  wire                marker_seen = marker_reg || td_marker_done;
  wire                inbound_closed = !cmp_inb_open[old_epoch] && !rsp_inb_open[old_epoch];

  assign finish = busy_reg && marker_seen && td_tags_clear && inbound_closed && td_ntf_idle;

  // Sequence state
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg   <= 1'b0;
      epoch_reg  <= 1'b0;
      mark_reg   <= 1'b0;
      marker_reg <= 1'b0;
    end else if (start) begin
      busy_reg   <= 1'b1;
      epoch_reg  <= !epoch_reg;
      mark_reg   <= 1'b1;
      marker_reg <= 1'b0;
    end else begin
      if (finish) begin
        busy_reg <= 1'b0;
      end
      if (td_mark_ready) begin
        mark_reg <= 1'b0;
      end
      if (busy_reg && td_marker_done) begin
        marker_reg <= 1'b1;
      end
    end
  end

  // Status
  // A completion wins over a clear in the same cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg <= 1'b0;
      ctx_reg  <= {CW_CTX_W{1'b0}};
    end else begin
      if (finish) begin
        done_reg <= 1'b1;
      end else if (done_clear) begin
        done_reg <= 1'b0;
      end
      if (start) begin
        ctx_reg <= start_ctx;
      end
    end
  end

  assign busy = busy_reg;
  assign done = done_reg;
  assign ctx = ctx_reg;
  assign inb_epoch = epoch_reg;
  assign td_mark_valid = mark_reg;
  assign td_mark_ctx = ctx_reg;
  assign td_ctx = ctx_reg;

endmodule
