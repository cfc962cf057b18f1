// Requester reorder buffer

module cw_req_rob (
    clk,
    rst_n,
    s_rd_valid,
    s_rd_data,
    s_rd_resp,
    s_rd_last,
    s_rd_slot,
    slot_alloc,
    slot_alloc_id,
    slot_alloc_beat,
    slot_full,
    slot_free,
    slot_free_id,
    rd_en,
    rd_addr,
    rd_data,
    landed,
    failed
);

  `include "cw_rma_defs.vh"

  localparam integer SLOTS = CW_REQ_SLOTS;
  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer CHUNK_BEAT_W = $clog2(CW_CHUNK_BEATS);
  localparam integer ROB_ADDR_W = SLOT_W + CHUNK_BEAT_W;

  input wire clk;
  input wire rst_n;

  input wire s_rd_valid;
  input wire [CW_BEAT_W-1:0] s_rd_data;
  input wire [CW_AXI_RESP_W-1:0] s_rd_resp;
  input wire s_rd_last;
  input wire [SLOT_W-1:0] s_rd_slot;

  input wire slot_alloc;
  output wire [SLOT_W-1:0] slot_alloc_id;
  input wire [CHUNK_BEAT_W-1:0] slot_alloc_beat;
  output wire slot_full;
  input wire slot_free;
  input wire [SLOT_W-1:0] slot_free_id;

  input wire rd_en;
  input wire [ROB_ADDR_W-1:0] rd_addr;
  output wire [CW_BEAT_W-1:0] rd_data;

  output wire [SLOTS-1:0] landed;
  output wire [SLOTS-1:0] failed;

  reg                 beat_valid_reg;
  reg [CW_BEAT_W-1:0] beat_data_reg;
  reg                 beat_error_reg;
  reg                 beat_last_reg;
  reg [   SLOT_W-1:0] beat_slot_reg;

  // Register the returning beat
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= s_rd_valid;
    end
  end

  always @(posedge clk) begin
    beat_data_reg  <= s_rd_data;
    beat_error_reg <= (s_rd_resp != CW_AXI_RESP_OKAY);
    beat_last_reg  <= s_rd_last;
    beat_slot_reg  <= s_rd_slot;
  end

  // Track slots and place beats by slot
  wire [CHUNK_BEAT_W-1:0] beat_index;
  wire [SLOTS*CHUNK_BEAT_W-1:0] fill_unused;
  wire [SLOTS-1:0] busy_unused;

  cw_slot_flags #(
      .SLOTS (SLOTS),
      .FILL_W(CHUNK_BEAT_W)
  ) u_slots (
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc     (slot_alloc),
      .alloc_beat(slot_alloc_beat),
      .alloc_id  (slot_alloc_id),
      .full      (slot_full),
      .free      (slot_free),
      .free_id   (slot_free_id),
      .land_valid(beat_valid_reg),
      .land_slot (beat_slot_reg),
      .land_last (beat_last_reg),
      .land_error(beat_error_reg),
      .land_beat (beat_index),
      .fill      (fill_unused),
      .busy      (busy_unused),
      .landed    (landed),
      .failed    (failed)
  );

  cw_ram_1r1w #(
      .DEPTH(SLOTS * CW_CHUNK_BEATS),
      .WIDTH(CW_BEAT_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (beat_valid_reg),
      .wr_addr({beat_slot_reg, beat_index}),
      .wr_data(beat_data_reg),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

endmodule
