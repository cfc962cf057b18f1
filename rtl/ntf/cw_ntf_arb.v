// Notification operation arbiter

module cw_ntf_arb (
    clk,
    rst_n,
    s_ntf_valid,
    s_ntf_ready,
    s_ntf_ctx,
    s_ntf_irq,
    s_ntf_entry,
    s_cmp_rec,
    s_cmp_rec_addr,
    s_rop_valid,
    s_rop_ready,
    s_rop_write,
    s_rop_ctx,
    s_rop_index,
    s_rop_wdata,
    s_rop_wstrb,
    scan_valid,
    scan_urgent,
    scan_ctx,
    scan_grant,
    others_valid,
    room,
    scan_room,
    op_valid,
    op_ntf,
    op_rop,
    op_scan,
    op_ctx,
    op_irq,
    op_entry,
    op_rec,
    op_rec_addr,
    op_write,
    op_index,
    op_wdata,
    op_wstrb,
    td_ctx,
    td_match
);

  `include "cw_rma_defs.vh"

  localparam integer PORTS = CW_NTF_SRCS + 2;
  localparam integer PORT_ROP = CW_NTF_SRCS;
  localparam integer PORT_SCAN = CW_NTF_SRCS + 1;

  input wire clk;
  input wire rst_n;

  // Sources
  input wire [CW_NTF_SRCS-1:0] s_ntf_valid;
  output wire [CW_NTF_SRCS-1:0] s_ntf_ready;
  input wire [CW_NTF_SRCS*CW_CTX_W-1:0] s_ntf_ctx;
  input wire [CW_NTF_SRCS-1:0] s_ntf_irq;
  input wire [CW_NTF_SRCS*CW_NE_W-1:0] s_ntf_entry;
  input wire s_cmp_rec;
  input wire [CW_ADDR_W-1:0] s_cmp_rec_addr;

  // Register operations
  input wire s_rop_valid;
  output wire s_rop_ready;
  input wire s_rop_write;
  input wire [CW_CTX_W-1:0] s_rop_ctx;
  input wire [CW_ROP_INDEX_W-1:0] s_rop_index;
  input wire [CW_REG_DATA_W-1:0] s_rop_wdata;
  input wire [CW_REG_STRB_W-1:0] s_rop_wstrb;

  // Scanner
  input wire scan_valid;
  input wire scan_urgent;
  input wire [CW_CTX_W-1:0] scan_ctx;
  output wire scan_grant;
  output wire others_valid;

  // Room for one more operation
  input wire room;
  input wire scan_room;

  // Granted operation
  output wire op_valid;
  output wire op_ntf;
  output wire op_rop;
  output wire op_scan;
  output reg [CW_CTX_W-1:0] op_ctx;
  output reg op_irq;
  output reg [CW_NE_W-1:0] op_entry;
  output wire op_rec;
  output wire [CW_ADDR_W-1:0] op_rec_addr;
  output wire op_write;
  output wire [CW_ROP_INDEX_W-1:0] op_index;
  output wire [CW_REG_DATA_W-1:0] op_wdata;
  output wire [CW_REG_STRB_W-1:0] op_wstrb;

  // Teardown view
  input wire [CW_CTX_W-1:0] td_ctx;
  output wire td_match;

  integer src;

  // Round-robin over sources, register operations and scanner
  // Register operations write nothing to memory and are taken even while the write queues
  // are full. An urgent scanner request takes the slot alone to bound the wait of a holdoff
  // check, and leaves the round-robin order unchanged.
  wire scan_open = scan_valid && scan_room;
  wire scan_alone = scan_open && scan_urgent;
  wire [PORTS-1:0] open_mask = {scan_room, 1'b1, {CW_NTF_SRCS{room}}};
  wire [PORTS-1:0] others_mask = {1'b1, {(PORTS - 1) {!scan_alone}}};
  wire [PORTS-1:0] req = {scan_valid, s_rop_valid, s_ntf_valid} & open_mask & others_mask &
                         {PORTS{rst_n}};
  wire [PORTS-1:0] grant;

  cw_rr_arb #(
      .N(PORTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(op_valid && !scan_alone),
      .grant  (grant)
  );

  assign others_valid = s_rop_valid || (s_ntf_valid != {CW_NTF_SRCS{1'b0}});

  assign s_ntf_ready = grant[CW_NTF_SRCS-1:0];
  assign s_rop_ready = grant[PORT_ROP];
  assign scan_grant = grant[PORT_SCAN];

  assign op_valid = (grant != {PORTS{1'b0}});
  assign op_ntf = (grant[CW_NTF_SRCS-1:0] != {CW_NTF_SRCS{1'b0}});
  assign op_rop = grant[PORT_ROP];
  assign op_scan = grant[PORT_SCAN];

  // Select the granted request
  always @* begin
    op_ctx   = {CW_CTX_W{1'b0}};
    op_irq   = 1'b0;
    op_entry = {CW_NE_W{1'b0}};
    for (src = 0; src < CW_NTF_SRCS; src = src + 1) begin
      if (grant[src]) begin
        op_ctx   = op_ctx | s_ntf_ctx[src*CW_CTX_W+:CW_CTX_W];
        op_irq   = op_irq | s_ntf_irq[src];
        op_entry = op_entry | s_ntf_entry[src*CW_NE_W+:CW_NE_W];
      end
    end
    if (grant[PORT_ROP]) begin
      op_ctx = op_ctx | s_rop_ctx;
    end
    if (grant[PORT_SCAN]) begin
      op_ctx = op_ctx | scan_ctx;
    end
  end

  // Mark a receive record
  assign op_rec = grant[CW_NTF_SRC_CMP] && s_cmp_rec;
  assign op_rec_addr = s_cmp_rec_addr;

  assign op_write = s_rop_write;
  assign op_index = s_rop_index;
  assign op_wdata = s_rop_wdata;
  assign op_wstrb = s_rop_wstrb;

  assign td_match = op_valid && (op_ctx == td_ctx);

endmodule
