// Netlist reset check

`timescale 1ns / 10ps

module gls_tb;

  localparam real HALF_PERIOD = 1.302;
  localparam integer CHECK_CYCLES = 64;
  localparam integer CONTROLS = 17;

  reg clk = 1'b0;
  reg rst_n;

  always #(HALF_PERIOD) clk = ~clk;

  // Outputs of the netlist
  wire         s_db_awready;
  wire         s_db_wready;
  wire [  7:0] s_db_bid;
  wire [  1:0] s_db_bresp;
  wire         s_db_bvalid;
  wire         s_db_arready;
  wire [  7:0] s_db_rid;
  wire [255:0] s_db_rdata;
  wire [  1:0] s_db_rresp;
  wire         s_db_rlast;
  wire         s_db_rvalid;
  wire         s_reg_awready;
  wire         s_reg_wready;
  wire [  1:0] s_reg_bresp;
  wire         s_reg_bvalid;
  wire         s_reg_arready;
  wire [ 31:0] s_reg_rdata;
  wire [  1:0] s_reg_rresp;
  wire         s_reg_rvalid;
  wire [  6:0] m_axi_awid;
  wire [ 47:0] m_axi_awaddr;
  wire [  7:0] m_axi_awlen;
  wire [  2:0] m_axi_awsize;
  wire [  1:0] m_axi_awburst;
  wire         m_axi_awvalid;
  wire [255:0] m_axi_wdata;
  wire [ 31:0] m_axi_wstrb;
  wire         m_axi_wlast;
  wire         m_axi_wvalid;
  wire         m_axi_bready;
  wire [  6:0] m_axi_arid;
  wire [ 47:0] m_axi_araddr;
  wire [  7:0] m_axi_arlen;
  wire [  2:0] m_axi_arsize;
  wire [  1:0] m_axi_arburst;
  wire         m_axi_arvalid;
  wire         m_axi_rready;
  wire         m_net_valid;
  wire [255:0] m_net_data;
  wire         m_net_vc;
  wire         m_net_head;
  wire         m_net_tail;
  wire         m_net_abort;
  wire         m_net_credit_valid;
  wire         m_net_credit_vc;

  // Keep every input idle, so only reset can make the handshakes known
  cw_rma dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_db_awid         (8'd0),
      .s_db_awaddr       (48'd0),
      .s_db_awlen        (8'd0),
      .s_db_awsize       (3'd0),
      .s_db_awburst      (2'd0),
      .s_db_awvalid      (1'b0),
      .s_db_awready      (s_db_awready),
      .s_db_wdata        (256'd0),
      .s_db_wstrb        (32'd0),
      .s_db_wlast        (1'b0),
      .s_db_wvalid       (1'b0),
      .s_db_wready       (s_db_wready),
      .s_db_bid          (s_db_bid),
      .s_db_bresp        (s_db_bresp),
      .s_db_bvalid       (s_db_bvalid),
      .s_db_bready       (1'b1),
      .s_db_arid         (8'd0),
      .s_db_araddr       (48'd0),
      .s_db_arlen        (8'd0),
      .s_db_arsize       (3'd0),
      .s_db_arburst      (2'd0),
      .s_db_arvalid      (1'b0),
      .s_db_arready      (s_db_arready),
      .s_db_rid          (s_db_rid),
      .s_db_rdata        (s_db_rdata),
      .s_db_rresp        (s_db_rresp),
      .s_db_rlast        (s_db_rlast),
      .s_db_rvalid       (s_db_rvalid),
      .s_db_rready       (1'b1),
      .s_reg_awaddr      (16'd0),
      .s_reg_awvalid     (1'b0),
      .s_reg_awready     (s_reg_awready),
      .s_reg_wdata       (32'd0),
      .s_reg_wstrb       (4'd0),
      .s_reg_wvalid      (1'b0),
      .s_reg_wready      (s_reg_wready),
      .s_reg_bresp       (s_reg_bresp),
      .s_reg_bvalid      (s_reg_bvalid),
      .s_reg_bready      (1'b1),
      .s_reg_araddr      (16'd0),
      .s_reg_arvalid     (1'b0),
      .s_reg_arready     (s_reg_arready),
      .s_reg_rdata       (s_reg_rdata),
      .s_reg_rresp       (s_reg_rresp),
      .s_reg_rvalid      (s_reg_rvalid),
      .s_reg_rready      (1'b1),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (1'b0),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (1'b0),
      .m_axi_bid         (7'd0),
      .m_axi_bresp       (2'd0),
      .m_axi_bvalid      (1'b0),
      .m_axi_bready      (m_axi_bready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (1'b0),
      .m_axi_rid         (7'd0),
      .m_axi_rdata       (256'd0),
      .m_axi_rresp       (2'd0),
      .m_axi_rlast       (1'b0),
      .m_axi_rvalid      (1'b0),
      .m_axi_rready      (m_axi_rready),
      .m_net_valid       (m_net_valid),
      .m_net_data        (m_net_data),
      .m_net_vc          (m_net_vc),
      .m_net_head        (m_net_head),
      .m_net_tail        (m_net_tail),
      .m_net_abort       (m_net_abort),
      .s_net_credit_valid(1'b0),
      .s_net_credit_vc   (1'b0),
      .s_net_valid       (1'b0),
      .s_net_data        (256'd0),
      .s_net_vc          (1'b0),
      .s_net_head        (1'b0),
      .s_net_tail        (1'b0),
      .s_net_abort       (1'b0),
      .m_net_credit_valid(m_net_credit_valid),
      .m_net_credit_vc   (m_net_credit_vc)
  );

  // Control outputs, one bit each
  wire [CONTROLS-1:0] control = {
    s_db_awready, s_db_wready, s_db_bvalid, s_db_arready, s_db_rvalid,
    s_reg_awready, s_reg_wready, s_reg_bvalid, s_reg_arready, s_reg_rvalid,
    m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready,
    m_net_valid, m_net_credit_valid
  };

  reg [20*8-1:0] control_name[0:CONTROLS-1];

  initial begin
    control_name[16] = "s_db_awready";
    control_name[15] = "s_db_wready";
    control_name[14] = "s_db_bvalid";
    control_name[13] = "s_db_arready";
    control_name[12] = "s_db_rvalid";
    control_name[11] = "s_reg_awready";
    control_name[10] = "s_reg_wready";
    control_name[9]  = "s_reg_bvalid";
    control_name[8]  = "s_reg_arready";
    control_name[7]  = "s_reg_rvalid";
    control_name[6]  = "m_axi_awvalid";
    control_name[5]  = "m_axi_wvalid";
    control_name[4]  = "m_axi_bready";
    control_name[3]  = "m_axi_arvalid";
    control_name[2]  = "m_axi_rready";
    control_name[1]  = "m_net_valid";
    control_name[0]  = "m_net_credit_valid";
  end

  integer reset_cycles;
  integer cycle;
  integer bit_index;
  integer errors;
  reg [CONTROLS-1:0] unknown_seen;

  initial begin
    errors = 0;
    unknown_seen = {CONTROLS{1'b0}};
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) begin
      reset_cycles = 16;
    end

    $timeformat(-9, 2, " ns", 0);

    // Hold reset from an unknown state
    $display("[gls] reset asserted for %0d cycles", reset_cycles);
    rst_n = (reset_cycles == 0);
    repeat (reset_cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("[gls] reset released at %0t", $time);

    // Check the handshakes every cycle after reset
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      for (bit_index = 0; bit_index < CONTROLS; bit_index = bit_index + 1) begin
        if (control[bit_index] !== 1'b0 && control[bit_index] !== 1'b1) begin
          if (!unknown_seen[bit_index]) begin
            $display("[gls] FAIL: %0s is %b in cycle %0d after reset",
                     control_name[bit_index], control[bit_index], cycle);
          end
          unknown_seen[bit_index] = 1'b1;
          errors = errors + 1;
        end
      end
      if (cycle % 16 == 15) begin
        $display("[gls] %0d cycles after reset checked, %0d unknown values", cycle + 1, errors);
      end
    end

    // Print the settled handshake values
    for (bit_index = CONTROLS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      $display("[gls]   %0s = %b", control_name[bit_index], control[bit_index]);
    end

    if (errors == 0) begin
      $display("[gls] PASS: %0d control outputs known for %0d cycles after reset", CONTROLS,
               CHECK_CYCLES);
    end else begin
      $display("[gls] FAIL: %0d unknown control values after reset", errors);
    end
    $finish;
  end

endmodule
