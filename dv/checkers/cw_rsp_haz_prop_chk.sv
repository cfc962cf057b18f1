// Hazard table properties

module cw_rsp_haz_prop_chk (
    clk,
    rst_n,
    lookup_word,
    insert_valid,
    insert_entry,
    entry_word,
    entry_live,
    entry_wait,
    cw_awvalid,
    cw_awaddr,
    cw_awlen,
    cw_awslot,
    cw_awblock,
    cw_bvalid,
    cw_bid,
    passed_reg
);

  `include "cw_rma_defs.vh"

  localparam integer WORD_W = CW_ADDR_W - CW_HAZ_WORD_LSB;
  localparam integer ENTRIES = CW_HAZ_ENTRIES;
  localparam integer LANES = CW_RSP_CMP_CLIENTS;
  localparam integer SLOTS = CW_CMPRSP_WSLOTS;
  localparam integer SLOT_W = CW_WR_SUB_ID_W;
  localparam integer BEAT_LSB = $clog2(CW_STRB_W);
  localparam integer OUT_W = 8;

  input wire clk;
  input wire rst_n;
  input wire [WORD_W-1:0] lookup_word;
  input wire insert_valid;
  input wire [CW_HAZ_INDEX_W-1:0] insert_entry;
  input wire [ENTRIES*WORD_W-1:0] entry_word;
  input wire [ENTRIES-1:0] entry_live;
  input wire [ENTRIES-1:0] entry_wait;
  input wire [LANES-1:0] cw_awvalid;
  input wire [LANES*CW_ADDR_W-1:0] cw_awaddr;
  input wire [LANES*CW_AXI_LEN_W-1:0] cw_awlen;
  input wire [SLOT_W-1:0] cw_awslot;
  input wire [LANES-1:0] cw_awblock;
  input wire [LANES-1:0] cw_bvalid;
  input wire [SLOT_W-1:0] cw_bid;
  input wire [LANES-1:0] passed_reg;

  // Find two live entries on one word
  reg twin_live;
  integer first;
  integer second;

  always @* begin
    twin_live = 1'b0;
    for (first = 0; first < ENTRIES; first = first + 1) begin
      for (second = first + 1; second < ENTRIES; second = second + 1) begin
        if (entry_live[first] && entry_live[second] &&
            (entry_word[first*WORD_W+:WORD_W] == entry_word[second*WORD_W+:WORD_W])) begin
          twin_live = 1'b1;
        end
      end
    end
  end

  // Find a write let through the gate onto a live word or the word being inserted. The range is
  // compared in byte addresses, apart from the table's own chunk and beat arithmetic.
  reg gated_live;
  reg [CW_ADDR_W-1:0] range_start;
  reg [CW_ADDR_W:0] range_end;
  reg [CW_ADDR_W-1:0] word_addr;
  integer lane;
  integer entry;

  always @* begin
    gated_live  = 1'b0;
    range_start = {CW_ADDR_W{1'b0}};
    range_end   = {(CW_ADDR_W + 1) {1'b0}};
    word_addr   = {CW_ADDR_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      range_start = {cw_awaddr[lane*CW_ADDR_W+BEAT_LSB+:CW_ADDR_W-BEAT_LSB], {BEAT_LSB{1'b0}}};
      range_end = {1'b0, range_start} +
          (({{(CW_ADDR_W - CW_AXI_LEN_W) {1'b0}}, cw_awlen[lane*CW_AXI_LEN_W+:CW_AXI_LEN_W]} +
            1'b1) << BEAT_LSB);
      if (cw_awvalid[lane] && !passed_reg[lane] && !cw_awblock[lane]) begin
        for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
          word_addr = {entry_word[entry*WORD_W+:WORD_W], {CW_HAZ_WORD_LSB{1'b0}}};
          if (entry_live[entry] && (word_addr >= range_start) &&
              ({1'b0, word_addr} < range_end)) begin
            gated_live = 1'b1;
          end
        end
        word_addr = {lookup_word, {CW_HAZ_WORD_LSB{1'b0}}};
        if (insert_valid && (word_addr >= range_start) && ({1'b0, word_addr} < range_end)) begin
          gated_live = 1'b1;
        end
      end
    end
  end

  // Follow the writes let through, and those still open at each insert
  wire [LANES-1:0] pass = cw_awvalid & ~passed_reg & ~cw_awblock;
  reg [OUT_W-1:0] req_open_reg;
  reg [SLOTS-1:0] rsp_open_reg;
  reg [OUT_W-1:0] req_ahead_reg[0:ENTRIES-1];
  reg [SLOTS-1:0] rsp_ahead_reg[0:ENTRIES-1];

  wire [OUT_W-1:0] req_open_next = req_open_reg + {{(OUT_W - 1) {1'b0}}, pass[0]} -
      {{(OUT_W - 1) {1'b0}}, cw_bvalid[0]};
  wire [SLOTS-1:0] rsp_open_next = (rsp_open_reg &
      ~({{(SLOTS - 1) {1'b0}}, cw_bvalid[1]} << cw_bid)) |
      ({{(SLOTS - 1) {1'b0}}, pass[1]} << cw_awslot);

  always @(posedge clk) begin
    if (!rst_n) begin
      req_open_reg <= {OUT_W{1'b0}};
      rsp_open_reg <= {SLOTS{1'b0}};
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        req_ahead_reg[entry] <= {OUT_W{1'b0}};
        rsp_ahead_reg[entry] <= {SLOTS{1'b0}};
      end
    end else begin
      req_open_reg <= req_open_next;
      rsp_open_reg <= rsp_open_next;
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (insert_valid && (insert_entry == entry[CW_HAZ_INDEX_W-1:0])) begin
          req_ahead_reg[entry] <= req_open_next;
          rsp_ahead_reg[entry] <= rsp_open_next;
        end else begin
          if (cw_bvalid[0] && (req_ahead_reg[entry] != {OUT_W{1'b0}})) begin
            req_ahead_reg[entry] <= req_ahead_reg[entry] - 1'b1;
          end
          rsp_ahead_reg[entry] <= rsp_ahead_reg[entry] & rsp_open_next;
        end
      end
    end
  end

  // Find a live entry that stopped waiting while a write let through before it is open
  reg wait_early;

  always @* begin
    wait_early = 1'b0;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (entry_live[entry] && !entry_wait[entry] &&
          ((req_ahead_reg[entry] != {OUT_W{1'b0}}) ||
           (rsp_ahead_reg[entry] != {SLOTS{1'b0}}))) begin
        wait_early = 1'b1;
      end
    end
  end

`ifdef FORMAL
  // Check one live entry per word, and no write let through onto a live word
  haz_one_live :
  assert property (@(posedge clk) !rst_n || !twin_live);
  haz_gate_live :
  assert property (@(posedge clk) !rst_n || !gated_live);

  // Check that an entry waits for every write let through before its insert
  haz_wait_older :
  assert property (@(posedge clk) !rst_n || !wait_early);
`else
  // Check one live entry per word, and no write let through onto a live word
  haz_one_live :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_live);
  haz_gate_live :
  assert property (@(posedge clk) disable iff (!rst_n) !gated_live);

  // Check that an entry waits for every write let through before its insert
  haz_wait_older :
  assert property (@(posedge clk) disable iff (!rst_n) !wait_early);
`endif

endmodule

bind cw_rsp_haz cw_rsp_haz_prop_chk u_cw_rsp_haz_prop_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .lookup_word (lookup_word),
    .insert_valid(insert_valid),
    .insert_entry(insert_entry),
    .entry_word  (entry_word),
    .entry_live  (entry_live),
    .entry_wait  (entry_wait),
    .cw_awvalid  (cw_awvalid),
    .cw_awaddr   (cw_awaddr),
    .cw_awlen    (cw_awlen),
    .cw_awslot   (cw_awslot),
    .cw_awblock  (cw_awblock),
    .cw_bvalid   (cw_bvalid),
    .cw_bid      (cw_bid),
    .passed_reg  (passed_reg)
);
