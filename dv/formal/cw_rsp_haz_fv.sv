// Hazard table proof harness

module cw_rsp_haz_fv (
    clk,
    rst_n,
    lookup_word,
    insert_valid,
    insert_entry,
    remove,
    cw_awvalid,
    cw_awaddr,
    cw_awlen,
    cw_awslot,
    cw_awfire,
    cw_bvalid,
    cw_bid
);

  `include "cw_rma_defs.vh"

  localparam integer WORD_W = CW_ADDR_W - CW_HAZ_WORD_LSB;
  localparam integer SLOTS = CW_CMPRSP_WSLOTS;
  localparam integer SLOT_W = CW_WR_SUB_ID_W;
  localparam integer BEAT_LSB = $clog2(CW_STRB_W);
  localparam integer CHUNK_LSB = $clog2(CW_CHUNK_BYTES);
  localparam integer OUT_W = 3;
  localparam integer SPAN_LSB = CHUNK_LSB + 1;

  input wire clk;
  input wire rst_n;
  input wire [WORD_W-1:0] lookup_word;
  input wire insert_valid;
  input wire [CW_HAZ_INDEX_W-1:0] insert_entry;
  input wire [CW_HAZ_ENTRIES-1:0] remove;
  input wire [CW_RSP_CMP_CLIENTS-1:0] cw_awvalid;
  input wire [CW_RSP_CMP_CLIENTS*CW_ADDR_W-1:0] cw_awaddr;
  input wire [CW_RSP_CMP_CLIENTS*CW_AXI_LEN_W-1:0] cw_awlen;
  input wire [SLOT_W-1:0] cw_awslot;
  input wire [CW_RSP_CMP_CLIENTS-1:0] cw_awfire;
  input wire [CW_RSP_CMP_CLIENTS-1:0] cw_bvalid;
  input wire [SLOT_W-1:0] cw_bid;

  wire lookup_hit;
  wire [CW_HAZ_ENTRIES*WORD_W-1:0] entry_word;
  wire [CW_HAZ_ENTRIES-1:0] entry_live;
  wire [CW_HAZ_ENTRIES-1:0] entry_wait;
  wire [CW_RSP_CMP_CLIENTS-1:0] cw_awblock;

  cw_rsp_haz u_haz (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_word(lookup_word),
      .lookup_hit(lookup_hit),
      .insert_valid(insert_valid),
      .insert_entry(insert_entry),
      .remove(remove),
      .entry_word(entry_word),
      .entry_live(entry_live),
      .entry_wait(entry_wait),
      .cw_awvalid(cw_awvalid),
      .cw_awaddr(cw_awaddr),
      .cw_awlen(cw_awlen),
      .cw_awslot(cw_awslot),
      .cw_awblock(cw_awblock),
      .cw_awfire(cw_awfire),
      .cw_bvalid(cw_bvalid),
      .cw_bid(cw_bid)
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

  // Follow the writes issued on each lane
  reg [OUT_W-1:0] req_fired_reg;
  reg [SLOTS-1:0] rsp_fired_reg;
  reg [1:0] held_reg;
  reg [CW_ADDR_W-1:0] held_addr_reg[0:1];
  reg [CW_AXI_LEN_W-1:0] held_len_reg[0:1];
  reg [SLOT_W-1:0] held_slot_reg;
  integer lane;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_fired_reg <= {OUT_W{1'b0}};
      rsp_fired_reg <= {SLOTS{1'b0}};
      held_reg      <= 2'b00;
    end else begin
      req_fired_reg <= req_fired_reg + {{(OUT_W - 1) {1'b0}}, cw_awfire[0]} -
          {{(OUT_W - 1) {1'b0}}, cw_bvalid[0]};
      rsp_fired_reg <= (rsp_fired_reg & ~({{(SLOTS - 1) {1'b0}}, cw_bvalid[1]} << cw_bid)) |
          ({{(SLOTS - 1) {1'b0}}, cw_awfire[1]} << cw_awslot);
      held_reg <= cw_awvalid & ~cw_awfire;
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < 2; lane = lane + 1) begin
      held_addr_reg[lane] <= cw_awaddr[lane*CW_ADDR_W+:CW_ADDR_W];
      held_len_reg[lane]  <= cw_awlen[lane*CW_AXI_LEN_W+:CW_AXI_LEN_W];
    end
    held_slot_reg <= cw_awslot;
  end

  // Drive the table the way the atomic engine and the completer lanes do
  always @* begin
    if (rst_n) begin
      assume (!insert_valid || (!lookup_hit && !entry_live[insert_entry]));
      assume (lookup_word[WORD_W-1:SPAN_LSB-CW_HAZ_WORD_LSB] == {(WORD_W - SPAN_LSB + CW_HAZ_WORD_LSB) {1'b0}});
      assume (req_fired_reg != {OUT_W{1'b1}});
      assume (!cw_bvalid[0] || (req_fired_reg != {OUT_W{1'b0}}));
      assume (!cw_bvalid[1] || rsp_fired_reg[cw_bid]);
      assume (!cw_awvalid[1] || !rsp_fired_reg[cw_awslot]);
      for (lane = 0; lane < 2; lane = lane + 1) begin
        assume (cw_awaddr[lane*CW_ADDR_W+SPAN_LSB+:CW_ADDR_W-SPAN_LSB] == {(CW_ADDR_W - SPAN_LSB) {1'b0}});
        assume ({1'b0, cw_awaddr[lane*CW_ADDR_W+BEAT_LSB+:CHUNK_LSB-BEAT_LSB]} +
                cw_awlen[lane*CW_AXI_LEN_W+:CHUNK_LSB-BEAT_LSB+1] < (1 << (CHUNK_LSB - BEAT_LSB)));
        assume (cw_awlen[lane*CW_AXI_LEN_W+CHUNK_LSB-BEAT_LSB+:CW_AXI_LEN_W-CHUNK_LSB+BEAT_LSB] == 0);
        assume (!cw_awfire[lane] || (cw_awvalid[lane] && !cw_awblock[lane]));
        if (held_reg[lane]) begin
          assume (cw_awvalid[lane]);
          assume (cw_awaddr[lane*CW_ADDR_W+:CW_ADDR_W] == held_addr_reg[lane]);
          assume (cw_awlen[lane*CW_AXI_LEN_W+:CW_AXI_LEN_W] == held_len_reg[lane]);
        end
      end
      if (held_reg[1]) begin
        assume (cw_awslot == held_slot_reg);
      end
    end
  end

endmodule
