// Release feature tests

  localparam longint unsigned HIGH_BASE = 48'hf800_0000_0000;
  localparam int HIGH_CTX = 192;
  localparam int PORT_OUTPUTS = 17;

  bit release_burst_watch = 0;
  bit release_reset_watch = 0;
  bit release_reg_watch = 0;

  // Host bursts and reads in flight seen at the pins
  typedef struct {
    longint cycle;
    longint unsigned addr;
    int len;
    int id;
    int walks_open;
  } release_burst_t;

  release_burst_t release_reads[NODES][$];
  longint release_last_beats[NODES][$];
  int release_last_ids[NODES][$];
  int release_in_flight[NODES];
  int release_in_flight_max[NODES];
  int release_walks_open[NODES];
  int release_walks_max[NODES];
  int release_walks_total[NODES];
  bit release_walk_id[NODES][128];
  longint release_bursts_checked = 0;

  // Register response times seen at the pins
  int release_reg_read_min = 1000;
  int release_reg_read_max = 0;
  int release_reg_write_max = 0;
  int release_ring_read_max = 0;
  int release_ring_write_max = 0;
  int release_reg_accesses = 0;

  // Reset cycles in which every port of a node was checked
  int release_reset_age[NODES];
  int release_reset_checked[NODES];

  string port_output_names[PORT_OUTPUTS] = '{
      "s_db_awready",
      "s_db_wready",
      "s_db_arready",
      "s_db_bvalid",
      "s_db_rvalid",
      "s_reg_awready",
      "s_reg_wready",
      "s_reg_arready",
      "s_reg_bvalid",
      "s_reg_rvalid",
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_arvalid",
      "m_axi_bready",
      "m_axi_rready",
      "m_net_valid",
      "m_net_credit_valid"
  };

  function automatic bit ring_register(int unsigned addr);
    int unsigned offset = addr & 16'hfffc;
    return offset >= 16'h4000 && offset < 16'h8000 && (offset & 16'h3f) >= 16'h04;
  endfunction

  // Check one host burst against the master's burst rules
  function automatic void release_burst_rule(int node, string kind, longint unsigned addr,
                                             int len);
    release_bursts_checked++;
    if (len > 7)
      tb_error($sformatf("node %0d %s %h has %0d beats, more than 8", node, kind, addr, len + 1));
    if ((addr & 48'he0) + (len + 1) * 32 > 256)
      tb_error($sformatf("node %0d %s %h of %0d beats crosses a 256-byte boundary", node, kind,
                         addr, len + 1));
  endfunction

  function automatic void release_reg_time(int node, bit write, int unsigned addr, int cycles);
    release_reg_accesses++;
    if (ring_register(addr)) begin
      if (write && cycles > release_ring_write_max) release_ring_write_max = cycles;
      if (!write && cycles > release_ring_read_max) release_ring_read_max = cycles;
      if (cycles > 16)
        tb_error($sformatf("node %0d ring register %h %s answered after %0d cycles, limit 16", node,
                           addr, write ? "write" : "read", cycles));
    end else if (write) begin
      if (cycles > release_reg_write_max) release_reg_write_max = cycles;
      if (cycles > 2)
        tb_error($sformatf("node %0d register %h write B %0d cycles after AW and W, expected 2",
                           node, addr, cycles));
    end else begin
      if (cycles > release_reg_read_max) release_reg_read_max = cycles;
      if (cycles < release_reg_read_min) release_reg_read_min = cycles;
      if (cycles != 2)
        tb_error($sformatf("node %0d register %h read answered %0d cycles after AR, expected 2",
                           node, addr, cycles));
    end
  endfunction

  for (genvar n = 0; n < NODES; n++) begin : g_release_watch
    logic [PORT_OUTPUTS-1:0] port_outputs;
    longint reg_ar_cycle;
    longint reg_both_cycle;
    int unsigned reg_read_addr;
    int unsigned reg_write_addr;
    bit reg_read_open;
    bit reg_write_open;
    bit reg_aw_seen;
    bit reg_w_seen;

    assign port_outputs = {
      g_node[n].db_awready_w,
      g_node[n].db_wready,
      g_node[n].db_arready,
      g_node[n].db_bvalid,
      g_node[n].db_rvalid,
      g_node[n].reg_awready,
      g_node[n].reg_wready,
      g_node[n].reg_arready,
      g_node[n].reg_bvalid,
      g_node[n].reg_rvalid,
      g_node[n].axi_awvalid,
      g_node[n].axi_wvalid,
      g_node[n].axi_arvalid,
      g_node[n].axi_bready,
      g_node[n].axi_rready,
      eg_valid[n],
      in_credit_valid[n]
    };

    always @(posedge clk) begin
      if (!rst_n[n]) begin
        release_in_flight[n] = 0;
        release_walks_open[n] = 0;
        for (int id = 0; id < 128; id++) release_walk_id[n][id] = 0;
        reg_read_open = 0;
        reg_write_open = 0;
        reg_aw_seen = 0;
        reg_w_seen = 0;

        // Check every port from the second reset cycle, once the reset has been clocked in
        if (release_reset_watch && release_reset_age[n] > 0) begin
          release_reset_checked[n]++;
          for (int i = 0; i < PORT_OUTPUTS; i++)
            if (port_outputs[PORT_OUTPUTS-1-i] !== 1'b0)
              tb_error($sformatf("node %0d %s is %b in reset cycle %0d", n, port_output_names[i],
                                 port_outputs[PORT_OUTPUTS-1-i], release_reset_age[n] + 1));
        end
        release_reset_age[n]++;
      end else begin
        release_reset_age[n] = 0;

        // Track host reads and table walks
        if (g_node[n].axi_rvalid && g_node[n].axi_rready && g_node[n].axi_rlast) begin
          release_in_flight[n]--;
          if (release_walk_id[n][g_node[n].axi_rid]) begin
            release_walk_id[n][g_node[n].axi_rid] = 0;
            release_walks_open[n]--;
          end
          if (release_burst_watch) begin
            release_last_beats[n].push_back(cycle);
            release_last_ids[n].push_back(int'(g_node[n].axi_rid));
          end
        end
        if (g_node[n].axi_arvalid && g_node[n].axi_arready) begin
          release_in_flight[n]++;
          if (release_in_flight[n] > release_in_flight_max[n])
            release_in_flight_max[n] = release_in_flight[n];
          if (g_node[n].axi_araddr >= TT_ADDR && g_node[n].axi_araddr < TT_ADDR + TT_SPAN) begin
            release_walk_id[n][g_node[n].axi_arid] = 1;
            release_walks_open[n]++;
            release_walks_total[n]++;
            if (release_walks_open[n] > release_walks_max[n])
              release_walks_max[n] = release_walks_open[n];
          end
          if (release_burst_watch) begin
            release_burst_rule(n, "AR", g_node[n].axi_araddr, int'(g_node[n].axi_arlen));
            release_reads[n].push_back('{cycle, g_node[n].axi_araddr, int'(g_node[n].axi_arlen),
                                         int'(g_node[n].axi_arid), release_walks_open[n]});
          end
        end
        if (release_burst_watch && g_node[n].axi_awvalid && g_node[n].axi_awready)
          release_burst_rule(n, "AW", g_node[n].axi_awaddr, int'(g_node[n].axi_awlen));

        // Time register responses from the handshakes
        if (release_reg_watch) begin
          if (reg_read_open && g_node[n].reg_rvalid) begin
            reg_read_open = 0;
            release_reg_time(n, 0, reg_read_addr, int'(cycle - reg_ar_cycle));
          end
          if (g_node[n].reg_arvalid && g_node[n].reg_arready) begin
            reg_read_open = 1;
            reg_ar_cycle = cycle;
            reg_read_addr = g_node[n].reg_araddr;
          end
          if (reg_write_open && g_node[n].reg_bvalid) begin
            reg_write_open = 0;
            release_reg_time(n, 1, reg_write_addr, int'(cycle - reg_both_cycle));
          end
          if (g_node[n].reg_awvalid && g_node[n].reg_awready) begin
            reg_aw_seen = 1;
            reg_write_addr = g_node[n].reg_awaddr;
          end
          if (g_node[n].reg_wvalid && g_node[n].reg_wready) reg_w_seen = 1;
          if (reg_aw_seen && reg_w_seen) begin
            reg_aw_seen = 0;
            reg_w_seen = 0;
            reg_write_open = 1;
            reg_both_cycle = cycle;
          end
        end
      end
    end
  end

  // Access a register and check its response and read data
  task automatic release_expect(int node, bit write, int unsigned addr, logic [31:0] wdata,
                                logic [1:0] resp_expected, logic [31:0] rdata_expected = 0,
                                logic [31:0] mask = '1);
    logic [31:0] rdata;
    logic [1:0] resp;
    reg_try(node, write, addr, wdata, -1, rdata, resp);
    if (resp !== resp_expected)
      tb_error($sformatf("node %0d %s %h answered %0d, expected %0d", node,
                         write ? "write" : "read", addr, resp, resp_expected));
    if (!write && (rdata & mask) !== (rdata_expected & mask))
      tb_error($sformatf("node %0d read %h gave %h, expected %h (mask %h)", node, addr, rdata,
                         rdata_expected, mask));
  endtask

  task automatic release_round_trip(int node, int unsigned addr, logic [31:0] value,
                                    logic [31:0] mask);
    release_expect(node, 1, addr, value, CW_AXI_RESP_OKAY);
    release_expect(node, 0, addr, 0, CW_AXI_RESP_OKAY, value, mask);
  endtask

  // Register map rules, reset values and response times of node 1
  task automatic test_release_registers();
    int unsigned unmapped[] = '{
        16'h0018, 16'h001c, 16'h002c, 16'h0048, 16'h004c, 16'h0058, 16'h007c, 16'h00ac,
        16'h00bc, 16'h00d0, 16'h0100, 16'h3ffc, 16'h8000, 16'hfffc
    };
    int unsigned id_value = reg_offset("CW_REG_ID_VALUE");
    int unsigned version_value = reg_offset("CW_REG_VERSION_VALUE");
    int ctx = CW_NUM_CTX - 1;
    logic [31:0] value;
    release_reg_watch = 1;

    // Read the identity at every byte address of its word
    $display("[%0d] ID and VERSION, read-only writes", cycle);
    for (int b = 0; b < 4; b++)
      release_expect(1, 0, reg_offset("CW_REG_ID") + b, 0, CW_AXI_RESP_OKAY, id_value);
    release_expect(1, 0, reg_offset("CW_REG_VERSION"), 0, CW_AXI_RESP_OKAY, version_value);

    // Write read-only registers
    release_expect(1, 1, reg_offset("CW_REG_ID"), 32'h0, CW_AXI_RESP_OKAY);
    release_expect(1, 1, reg_offset("CW_REG_VERSION"), 32'hffff_ffff, CW_AXI_RESP_OKAY);
    release_expect(1, 1, reg_offset("CW_REG_STATUS"), 32'hffff_ffff, CW_AXI_RESP_OKAY);
    release_expect(1, 0, reg_offset("CW_REG_ID"), 0, CW_AXI_RESP_OKAY, id_value);
    release_expect(1, 0, reg_offset("CW_REG_VERSION"), 0, CW_AXI_RESP_OKAY, version_value);
    release_expect(1, 0, reg_offset("CW_REG_STATUS"), 0, CW_AXI_RESP_OKAY, 0);
    reg_read(1, ctx_offset(0, "CW_CTX_RING_WRITE"), value);
    release_expect(1, 1, ctx_offset(0, "CW_CTX_RING_WRITE"), value + 5, CW_AXI_RESP_OKAY);
    release_expect(1, 0, ctx_offset(0, "CW_CTX_RING_WRITE"), 0, CW_AXI_RESP_OKAY, value);

    // Read and write unmapped addresses
    $display("[%0d] %0d unmapped global addresses", cycle, unmapped.size());
    foreach (unmapped[i]) begin
      release_expect(1, 0, unmapped[i], 0, CW_AXI_RESP_SLVERR, 0);
      release_expect(1, 1, unmapped[i], 32'hffff_ffff, CW_AXI_RESP_SLVERR);
    end

    // Read the receive-ring registers at their reset values, drained and disabled
    $display("[%0d] receive-ring registers of contexts %0d and 3", cycle, ctx);
    for (int offset = 16'h24; offset <= 16'h3c; offset += 4) begin
      logic [31:0] reset_value = (offset == 16'h3c) ? reg_offset("CW_RECV_STATUS_DRAINED") : 0;
      release_expect(1, 0, ctx_offset(ctx, "CW_CTX_CTRL") + offset, 0, CW_AXI_RESP_OKAY,
                     reset_value);
      release_expect(1, 0, ctx_offset(3, "CW_CTX_CTRL") + offset, 0, CW_AXI_RESP_OKAY,
                     reset_value);
    end
    release_expect(1, 1, ctx_offset(ctx, "CW_CTX_RECV_WRITE"), 32'hffff_ffff, CW_AXI_RESP_OKAY);
    release_expect(1, 0, ctx_offset(ctx, "CW_CTX_RECV_WRITE"), 0, CW_AXI_RESP_OKAY, 0);

    // Check that nothing took the unmapped writes
    release_expect(1, 0, reg_offset("CW_REG_STATUS"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, reg_offset("CW_REG_TIMEOUT"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, reg_offset("CW_REG_NODE_ID"), 0, CW_AXI_RESP_OKAY, model.node_numbers[1]);
    release_expect(1, 0, reg_offset("CW_REG_TD_STATUS"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, reg_offset("CW_REG_INV_STATUS"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, ctx_offset(ctx, "CW_CTX_CTRL"), 0, CW_AXI_RESP_OKAY, 0);

    // Round-trip the global fields
    $display("[%0d] global read-write fields", cycle);
    release_round_trip(1, reg_offset("CW_REG_TIMEOUT"), 32'h0000_beef, 32'hffff);
    release_round_trip(1, reg_offset("CW_REG_NODE_ID"), 32'h0000_0abc, 32'hfff);
    reg_write(1, reg_offset("CW_REG_NODE_ID"), model.node_numbers[1]);
    release_round_trip(1, reg_offset("CW_REG_TT_BASE_LO"), 32'hdead_bee8, 32'hffff_fff8);
    release_round_trip(1, reg_offset("CW_REG_TT_BASE_HI"), 32'h0000_f00d, 32'hffff);
    release_round_trip(1, reg_offset("CW_REG_TT_SIZE"), 32'h0012_3456, 32'hffff_ffff);
    release_round_trip(1, reg_offset("CW_REG_INV_PAGE_LO"), 32'h8765_4321, 32'hffff_ffff);
    release_round_trip(1, reg_offset("CW_REG_INV_PAGE_HI"), 32'h0000_000a, 32'hf);
    release_round_trip(1, reg_offset("CW_REG_MSI_ADDR_LO"), 32'h1357_9bdc, 32'hffff_fffc);
    release_round_trip(1, reg_offset("CW_REG_MSI_ADDR_HI"), 32'h0000_2468, 32'hffff);
    release_expect(1, 0, reg_offset("CW_REG_INV_CMD"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, reg_offset("CW_REG_TD_CMD"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 1, reg_offset("CW_REG_TIMEOUT") + 3, 32'h0000_0042, CW_AXI_RESP_OKAY);
    release_expect(1, 0, reg_offset("CW_REG_TIMEOUT"), 0, CW_AXI_RESP_OKAY, 32'h42, 32'hffff);
    set_timeout(1, 0);
    set_msi_addr(1);

    // Round-trip the fields of the last context, which stays disabled
    $display("[%0d] context %0d registers", cycle, ctx);
    release_round_trip(1, ctx_offset(ctx, "CW_CTX_CTRL"), 32'h0000_a502, 32'h0001_ff03);
    release_expect(1, 1, ctx_offset(ctx, "CW_CTX_CTRL"), 32'h0001_0000, CW_AXI_RESP_OKAY);
    release_expect(1, 0, ctx_offset(ctx, "CW_CTX_CTRL"), 0, CW_AXI_RESP_OKAY, 0, 32'h0001_ff03);
    release_round_trip(1, ctx_offset(ctx, "CW_CTX_RING_BASE_LO"), 32'h1234_5670, 32'hffff_fff0);
    release_round_trip(1, ctx_offset(ctx, "CW_CTX_RING_BASE_HI"), 32'h0000_9876, 32'hffff);
    release_round_trip(1, ctx_offset(ctx, "CW_CTX_RING_SIZE"), 7, 32'h1f);
    release_expect(1, 1, ctx_offset(ctx, "CW_CTX_RING_SIZE"), 20, CW_AXI_RESP_OKAY);
    release_expect(1, 0, ctx_offset(ctx, "CW_CTX_RING_SIZE"), 0, CW_AXI_RESP_OKAY, 15, 32'h1f);
    release_expect(1, 1, ctx_offset(ctx, "CW_CTX_RING_SIZE"), 31, CW_AXI_RESP_OKAY);
    release_expect(1, 0, ctx_offset(ctx, "CW_CTX_RING_SIZE"), 0, CW_AXI_RESP_OKAY, 15, 32'h1f);
    release_round_trip(1, ctx_offset(ctx, "CW_CTX_RING_READ"), 32'h0000_beef, 32'hffff);
    release_round_trip(1, ctx_offset(ctx, "CW_CTX_IRQ_MOD"), 32'h1234_5678, 32'hffff_ffff);
    release_round_trip(1, ctx_offset(ctx, "CW_CTX_MSI_DATA"), 32'hcafe_f00d, 32'hffff_ffff);
    release_expect(1, 1, ctx_offset(ctx, "CW_CTX_RING_STATUS"), 32'h3, CW_AXI_RESP_OKAY);
    release_expect(1, 0, ctx_offset(ctx, "CW_CTX_RING_STATUS"), 0, CW_AXI_RESP_OKAY, 0, 32'h3);

    // Count refused doorbells and an origin error, then clear them by writes
    $display("[%0d] counters and the first-error capture", cycle);
    for (int i = 0; i < 3; i++)
      db_raw(1, db_addr(0, 1, 1, CW_CMD_PUT), 0, CW_DB_AWSIZE, CW_AXI_BURST_INCR, 32'h0000_00ff,
             put_data(src_page(1), dst_page(0), 8));
    put(1, 0, 1, 1, src_page(2), dst_page(0), 0);
    wait_done(40000, 100);
    release_expect(1, 0, reg_offset("CW_REG_CNT_DB_REJECT"), 0, CW_AXI_RESP_OKAY, 3);
    release_expect(1, 0, reg_offset("CW_REG_CNT_LOCAL_ERR"), 0, CW_AXI_RESP_OKAY, 1);
    release_expect(1, 0, reg_offset("CW_REG_ERR_INFO"), 0, CW_AXI_RESP_OKAY,
                   32'h8000_0000 | (CW_CMD_PUT << 12) | (1 << 4) | 1);
    release_expect(1, 1, reg_offset("CW_REG_CNT_DB_REJECT"), 32'h5a5a_5a5a, CW_AXI_RESP_OKAY);
    release_expect(1, 0, reg_offset("CW_REG_CNT_DB_REJECT"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 1, reg_offset("CW_REG_ERR_INFO"), 32'h0000_ffff, CW_AXI_RESP_OKAY);
    release_expect(1, 0, reg_offset("CW_REG_ERR_INFO"), 0, CW_AXI_RESP_OKAY, 32'h8000_0000,
                   32'h8000_0000);
    clear_counters(1);
    release_expect(1, 0, reg_offset("CW_REG_ERR_INFO"), 0, CW_AXI_RESP_OKAY, 0);
    foreach (counter_names[i])
      release_expect(1, 0, reg_offset(counter_names[i]), 0, CW_AXI_RESP_OKAY, 0);

    // Load every read-write register, reset the node and read them back as zero
    $display("[%0d] reset values", cycle);
    reg_write(1, reg_offset("CW_REG_TIMEOUT"), 32'h77);
    reg_write(1, reg_offset("CW_REG_TT_BASE_LO"), 32'hffff_fff8);
    reg_write(1, reg_offset("CW_REG_TT_SIZE"), 32'h100);
    reg_write(1, reg_offset("CW_REG_INV_PAGE_LO"), 32'h55);
    reg_write(1, ctx_offset(ctx, "CW_CTX_RING_BASE_LO"), 32'hffff_fff0);
    reg_write(1, ctx_offset(ctx, "CW_CTX_RING_SIZE"), 9);
    reg_write(1, ctx_offset(ctx, "CW_CTX_IRQ_MOD"), 32'hffff_ffff);
    reg_write(1, ctx_offset(ctx, "CW_CTX_MSI_DATA"), 32'hffff_ffff);
    reg_write(1, ctx_offset(ctx, "CW_CTX_RING_READ"), 32'h1234);
    reg_write(1, ctx_offset(ctx, "CW_CTX_CTRL"), 32'h0000_ff03);
    imm_ntf(0, 1, 2, 2, 64'h0123_4567_89ab_cdef, dst_page(1), 8, CMP_NTF);
    wait_done(40000, 100);
    reset_node(1, 10);
    tick(4);
    foreach (counter_names[i])
      release_expect(1, 0, reg_offset(counter_names[i]), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, reg_offset("CW_REG_CTRL"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, reg_offset("CW_REG_NODE_ID"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, reg_offset("CW_REG_TIMEOUT"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, reg_offset("CW_REG_TT_BASE_LO"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, reg_offset("CW_REG_TT_SIZE"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, reg_offset("CW_REG_INV_PAGE_LO"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, reg_offset("CW_REG_MSI_ADDR_LO"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, reg_offset("CW_REG_MSI_ADDR_HI"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, reg_offset("CW_REG_ERR_INFO"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, reg_offset("CW_REG_ID"), 0, CW_AXI_RESP_OKAY, id_value);
    release_expect(1, 0, ctx_offset(ctx, "CW_CTX_CTRL"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, ctx_offset(2, "CW_CTX_CTRL"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, ctx_offset(2, "CW_CTX_RING_WRITE"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, ctx_offset(ctx, "CW_CTX_RING_BASE_LO"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, ctx_offset(ctx, "CW_CTX_RING_SIZE"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, ctx_offset(ctx, "CW_CTX_RING_READ"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, ctx_offset(ctx, "CW_CTX_IRQ_MOD"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, ctx_offset(ctx, "CW_CTX_MSI_DATA"), 0, CW_AXI_RESP_OKAY, 0);

    // Bring the node back and run traffic through it
    setup_node(1, 16, 90);
    clear_counters(0);
    $display("[%0d] traffic after the reset", cycle);
    for (int i = 0; i < 40; i++) begin
      int src_node = $urandom_range(1);
      int dst_node = $urandom_range(1);
      random_command(src_node, dst_node, 16, 2);
    end
    wait_done();
    release_reg_watch = 0;
    $display("PERF register_read %0d to %0d cycles after AR, write B at most %0d (both 2 expected)",
             release_reg_read_min, release_reg_read_max, release_reg_write_max);
    $display("PERF ring_register read %0d and write %0d cycles (limit 16), %0d accesses timed",
             release_ring_read_max, release_ring_write_max, release_reg_accesses);
    if (release_reg_accesses == 0) tb_error("no register access was timed");
  endtask

  // Every command with every notification on the upper 64 contexts, at 48-bit addresses
  task automatic test_release_high_contexts();
    longint unsigned msi_base = HIGH_BASE | 48'h07ff_0000_0000;
    mem_timing(8, 30, 4, 20, 10);
    switch_delays(4, 4);

    // Enable the upper contexts on both nodes
    $display("[%0d] contexts %0d to %0d enabled on both nodes", cycle, HIGH_CTX, CW_NUM_CTX - 1);
    for (int n = 0; n < NODES; n++) begin
      for (int c = HIGH_CTX; c < CW_NUM_CTX; c++) setup_ctx(n, c, 1, 1, 8'(c + 3 * n));

      // Interrupt on every entry of the last context, with the MSI address above bit 43
      set_irq_mod(n, CW_NUM_CTX - 1, 1, 0);
      reg_write(n, reg_offset("CW_REG_MSI_ADDR_LO"), 32'(msi_base + 64 * n));
      reg_write(n, reg_offset("CW_REG_MSI_ADDR_HI"), 32'(msi_base >> 32));
      model.msi_addr[n] = msi_base + 64 * n;
    end

    // Send every command kind between the upper contexts
    for (int round = 0; round < 4; round++) begin
      $display("[%0d] round %0d: puts, immediate puts, notification puts, gets and atomics", cycle,
               round);
      for (int i = 0; i < CW_NUM_CTX - HIGH_CTX; i++) begin
        int src_node = (i + round) % 2;
        int dst_node = 1 - src_node;
        int src_ctx = HIGH_CTX + i;
        int dst_ctx = CW_NUM_CTX - 1 - i;
        longint unsigned src = HIGH_BASE + 48'h0100_0000 * src_node + 4096 * i;
        longint unsigned dst = HIGH_BASE + 48'h0200_0000 * dst_node + 4096 * (64 * round + i);
        longint unsigned word = HIGH_BASE + 48'h0300_0000 + 8 * (64 * round + i);
        bit irq = (src_ctx == CW_NUM_CTX - 1) || (dst_ctx == CW_NUM_CTX - 1);
        case ((i + round) % 6)
          0: put_ntf(src_node, dst_node, src_ctx, dst_ctx, src + 8 * i, dst + 3 * i,
                     $urandom_range(4096 - 8 * i, 1), ALL_NTF, irq);
          1: imm_ntf(src_node, dst_node, src_ctx, dst_ctx, random_word(), dst + 8 * round,
                     8, ALL_NTF, irq);
          2: ntf_put(src_node, dst_node, src_ctx, dst_ctx, random_word(), 8'(i), ALL_NTF,
                     irq);
          3: get(src_node, dst_node, src_ctx, dst_ctx, src + 5 * i, dst + 7 * i,
                 $urandom_range(2048, 1), ALL_NTF, DB_TOGETHER, 0, 0, irq);
          4: amo_ntf(src_node, dst_node, src_ctx, dst_ctx, CW_CMD_FADD, 64'h1_0000_0001 * (i + 1),
                     word, ALL_NTF, irq);
          default:
          db_store(src_node, db_addr(dst_node, dst_ctx, src_ctx, CW_CMD_CAS, 1, 0, irq, ALL_NTF),
                   cas_data(32'(init_word(dst_node, word)), 32'h600d_0000 | i, word));
        endcase
      end
      wait_done();
    end
    $display("[%0d] %0d MSIs written", cycle, model.msi_total);
    if (model.msi_total == 0) tb_error("no MSI reached the high MSI address");
  endtask

  // Fill all 1,024 TLB entries of node 0 and use them again without a walk
  task automatic test_release_tlb_capacity();
    localparam int ENTRIES = 1024;
    longint unsigned pages[ENTRIES];
    longint unsigned dst;
    int walks_first;
    int walks_second;
    mem_timing(6, 12, 4, 8, 0);
    cw_tb_xlat_pkg::access_log_on = 1;
    for (int n = 0; n < NODES; n++) xlat_setup(n);
    dst = xlat_page(1, 2, 0, 1);

    // Map consecutive pages, four to every set
    for (int i = 0; i < ENTRIES; i++) pages[i] = xlat_page(0, 1, 1, 0);
    for (int pass = 0; pass < 2; pass++) begin
      int walks_before = release_walks_total[0];
      $display("[%0d] pass %0d: %0d puts from %0d source pages", cycle, pass, ENTRIES, ENTRIES);
      for (int i = 0; i < ENTRIES; i++)
        xput(0, 1, 1, 2, pages[i] + 64 * (i % 64) + pass, dst + 8 * (i % 512), 8);
      wait_done();
      if (pass == 0) walks_first = release_walks_total[0] - walks_before;
      else walks_second = release_walks_total[0] - walks_before;
    end
    $display("[%0d] node 0 table reads: %0d in the first pass, %0d in the second; node 1: %0d",
             cycle, walks_first, walks_second, release_walks_total[1]);
    if (walks_first != ENTRIES)
      tb_error($sformatf("first pass made %0d table reads, expected %0d", walks_first, ENTRIES));
    if (walks_second != 0)
      tb_error($sformatf("second pass made %0d table reads with %0d pages held", walks_second,
                         ENTRIES));
    if (release_walks_total[1] != 1)
      tb_error($sformatf("node 1 made %0d table reads for one page", release_walks_total[1]));
    xlat_scoreboard();
  endtask

  // Eight walks in flight at node 0, and a hit served while walks wait
  task automatic test_release_tlb_walks();
    localparam int COLD = 8;
    localparam int LATE = 3;
    longint unsigned warm;
    longint unsigned warm_frame;
    longint unsigned remote_dst;
    longint unsigned remote_src;
    longint unsigned remote_put_src;
    longint unsigned cold_dst[COLD];
    longint unsigned cold_src[COLD];
    longint unsigned cold_local[COLD];
    longint unsigned late_dst[LATE];
    longint hit_read_cycle = -1;
    int open_at_hit = 0;
    int reads_before;
    mem_timing(6, 12, 4, 8, 0);
    cw_tb_xlat_pkg::access_log_on = 1;
    for (int n = 0; n < NODES; n++) xlat_setup(n);
    warm = xlat_page(0, 1, 1, 0);
    warm_frame = model.xlat.frame_of(0, warm >> 12);
    remote_dst = xlat_page(1, 2, 0, 1);
    remote_src = xlat_page(1, 4, 1, 0);
    remote_put_src = xlat_page(1, 2, 1, 0);
    for (int i = 0; i < COLD; i++) begin
      cold_dst[i] = xlat_page(0, 3, 0, 1);
      cold_src[i] = xlat_page(0, 4, 1, 0);
      cold_local[i] = xlat_page(0, 5, 0, 1);
    end
    for (int i = 0; i < LATE; i++) late_dst[i] = xlat_page(0, 3, 0, 1);

    // Warm the pages that are meant to hit
    $display("[%0d] warm node 0 page %h and the node 1 pages", cycle, warm);
    xput(0, 1, 1, 2, warm, remote_dst, 64);
    xput(1, 0, 2, 3, remote_put_src, xlat_page(0, 3, 0, 1), 8);
    xget(0, 1, 5, 4, remote_src, xlat_page(0, 5, 0, 1), 64);
    wait_done();
    slow_walks(0, 400, 0);

    // Miss at three clients of node 0 with slow table reads
    release_walks_max[0] = 0;
    $display("[%0d] %0d misses at each of node 0's completer request lane, responder and %s",
             cycle, COLD, "response lane");
    for (int i = 0; i < COLD; i++) begin
      xput(1, 0, 2, 3, remote_put_src + 64 * i, cold_dst[i] + 128 + 64 * i, 64);
      xget(1, 0, 2, 4, cold_src[i] + 64 * i, remote_dst + 512 + 64 * i, 64);
      xget(0, 1, 5, 4, remote_src + 1024 + 64 * i, cold_local[i] + 64 * i, 64);
    end
    wait_done(100000);
    $display("[%0d] at most %0d walks in flight", cycle, release_walks_max[0]);
    if (release_walks_max[0] > 8)
      tb_error($sformatf("%0d walks in flight, limit 8", release_walks_max[0]));
    if (release_walks_max[0] < 8)
      tb_error($sformatf("at most %0d walks in flight with %0d misses, expected 8",
                         release_walks_max[0], 3 * COLD));

    // Put from the warm page while fewer than eight walks wait, so no miss holds the lookup
    $display("[%0d] %0d misses at the completer request lane, then a put from the warm page",
             cycle, LATE);
    for (int i = 0; i < LATE; i++)
      xput(1, 0, 2, 3, remote_put_src + 1024 + 64 * i, late_dst[i], 64);
    for (int i = 0; i < 3000 && release_walks_open[0] < LATE; i++) tick(1);
    reads_before = release_reads[0].size();
    release_burst_watch = 1;
    xput(0, 1, 1, 2, warm + 256, remote_dst + 256, 64);
    for (int i = 0; i < 300 && hit_read_cycle < 0; i++) begin
      tick(1);
      foreach (release_reads[0][k])
        if (k >= reads_before && (release_reads[0][k].addr >> 12) == warm_frame) begin
          hit_read_cycle = release_reads[0][k].cycle;
          open_at_hit = release_reads[0][k].walks_open;
        end
    end
    release_burst_watch = 0;
    $display("[%0d] the warm put read its payload at cycle %0d with %0d walks open", cycle,
             hit_read_cycle, open_at_hit);
    if (hit_read_cycle < 0) tb_error("the put from the warm page read no payload");
    else if (open_at_hit == 0) tb_error("the warm put was served only after the walks returned");
    wait_done(100000);
    slow_walks(0, 0);
    xlat_scoreboard();
  endtask

  // Payload bursts, reads in flight and the header ahead of the payload
  task automatic test_release_payload_bursts();
    longint unsigned page = src_page(3);
    int payload_reads = 0;
    bit aligned = 1;
    longint last_beat = -1;
    longint head_cycle;
    release_burst_watch = 1;

    // One 4 KB put with 77-cycle reads
    $display("[%0d] one 4 KB put with 77-cycle host reads", cycle);
    mem_timing(77, 77, 10, 10, 0, 0);
    clear_events();
    record_events = 1;
    for (int n = 0; n < NODES; n++) begin
      release_reads[n].delete();
      release_last_beats[n].delete();
      release_last_ids[n].delete();
    end
    put(0, 1, 1, 1, page, dst_page(1), 4096);
    wait_done(40000, 100);
    record_events = 0;
    foreach (release_reads[0][i]) begin
      release_burst_t read = release_reads[0][i];
      if (read.addr >= page && read.addr < page + 4096) begin
        payload_reads++;
        if (read.len != 7 || read.addr % 256 != 0) aligned = 0;
        foreach (release_last_beats[0][k])
          if (release_last_beats[0][k] > read.cycle && release_last_ids[0][k] == read.id) begin
            if (release_last_beats[0][k] > last_beat) last_beat = release_last_beats[0][k];
            break;
          end
      end
    end
    head_cycle = (egress_head_cycles[0].size() > 0) ? egress_head_cycles[0][0] : -1;
    $display("[%0d] %0d payload reads, header at cycle %0d, last payload beat at cycle %0d",
             cycle, payload_reads, head_cycle, last_beat);
    if (payload_reads != 16 || !aligned)
      tb_error($sformatf("4 KB payload read in %0d bursts, expected 16 aligned 256-byte bursts",
                         payload_reads));
    if (head_cycle < 0 || last_beat < 0) tb_error("header or payload beats not seen");
    else if (head_cycle >= last_beat)
      tb_error($sformatf("header left at cycle %0d, after the last payload beat at %0d",
                         head_cycle, last_beat));

    // Long reads, so that every read ID is taken
    $display("[%0d] 4 KB puts with 400-cycle host reads", cycle);
    mem_timing(400, 400, 10, 10, 0, 0);
    release_in_flight_max[0] = 0;
    for (int i = 0; i < 6; i++) put(0, 1, i, i, src_page(10 + i), dst_page(1), 4096);
    wait_done(100000, 100);
    $display("[%0d] at most %0d reads in flight at node 0", cycle, release_in_flight_max[0]);
    if (release_in_flight_max[0] != CW_RD_IDS)
      tb_error($sformatf("at most %0d reads in flight, expected %0d", release_in_flight_max[0],
                         CW_RD_IDS));

    // Mixed traffic at every alignment under backpressure
    $display("[%0d] mixed traffic both ways with every burst checked", cycle);
    mem_timing(4, 40, 2, 30, 20);
    switch_delays(6, 8);
    for (int i = 0; i < 300; i++) begin
      int src_node = $urandom_range(1);
      int dst_node = $urandom_range(1);
      random_any(src_node, dst_node, 16, 3);
    end
    wait_done();
    release_burst_watch = 0;
    $display("[%0d] %0d host bursts checked against the 8-beat and 256-byte rules", cycle,
             release_bursts_checked);
    if (release_bursts_checked == 0) tb_error("no host burst was checked");
  endtask

  // Every port of a node idle while it is held in reset in mid-traffic
  task automatic test_release_reset_ports();
    mem_timing(4, 40, 2, 30, 20);
    switch_delays(6, 8);
    release_reset_watch = 1;
    for (int node = 0; node < NODES; node++) begin
      int checked_before = release_reset_checked[node];
      $display("[%0d] traffic both ways, then node %0d reset", cycle, node);
      for (int i = 0; i < 200; i++) begin
        bit pick_get = ($urandom_range(3) == 0);
        int src_node = $urandom_range(1);
        int dst_node = $urandom_range(1);
        if (pick_get) random_get(src_node, dst_node, 16, 4);
        else random_command(src_node, dst_node, 16, 4);
      end
      tick(150 + $urandom_range(150));
      if (drivers_idle()) tb_error("doorbells finished before the reset");
      reset_node(node, 24);
      wait_done(200000, 3000);
      $display("[%0d] node %0d ports checked in %0d reset cycles", cycle, node,
               release_reset_checked[node] - checked_before);
      if (release_reset_checked[node] - checked_before < 20)
        tb_error($sformatf("node %0d ports checked in only %0d reset cycles", node,
                           release_reset_checked[node] - checked_before));
      setup_node(node, 16, 140 + 20 * node);
      for (int n = 0; n < NODES; n++) clear_counters(n);
    end
    release_reset_watch = 0;
    $display("[%0d] traffic after the resets", cycle);
    for (int i = 0; i < 80; i++) begin
      int src_node = $urandom_range(1);
      int dst_node = $urandom_range(1);
      random_command(src_node, dst_node, 16, 2);
    end
  endtask

  // Collect the NACKs node 1 sends for injected requests
  bit release_nack_watch = 0;
  int release_nack_codes[$];

  always @(posedge clk)
    if (release_nack_watch && rst_n[1] && eg_valid[1] && eg_head[1] && eg_vc[1] == CW_VC_RSP &&
        eg_data[1][CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] == CW_PKT_NACK &&
        eg_data[1][CW_HDR_TAG_LSB+:CW_TAG_W] inside {[200 : 202]} &&
        eg_data[1][CW_HDR_GEN_LSB+:CW_GEN_W] == 5)
      release_nack_codes.push_back(int'(eg_data[1][CW_HDR_ERR_LSB+:CW_ERR_W]));

  // Requests that a correct origin never sends, placed on node 1's ingress
  task automatic test_release_unsupported();
    localparam int ERR_UNSUPPORTED = 12;
    logic [3:0] types[3] = '{CW_PKT_NTF_PUT, CW_PKT_PUT, CW_PKT_AMO_REQ};
    logic [2:0] commands[3] = '{CW_CMD_NTF_PUT, CW_CMD_PUT, CW_CMD_GET};
    logic [255:0] beats[$];
    logic [255:0] header;
    release_nack_watch = 1;

    // Inject a management notification put, a management put and an atomic request for a get
    for (int i = 0; i < 3; i++) begin
      header = '0;
      header[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] = types[i];
      header[CW_HDR_DST_NODE_LSB+:CW_NODE_W] = model.node_numbers[1];
      header[CW_HDR_SRC_NODE_LSB+:CW_NODE_W] = model.node_numbers[0];
      header[CW_HDR_DST_CTX_LSB+:CW_CTX_W] = 3;
      header[CW_HDR_SRC_CTX_LSB+:CW_CTX_W] = 3;
      header[CW_HDR_INC_LSB+:CW_INC_W] = 8'hee;
      header[CW_HDR_MGMT_BIT] = (i < 2);
      header[CW_HDR_PRIV_BIT] = 1;
      header[CW_HDR_BYPASS_BIT] = 1;
      header[CW_HDR_CMD_LSB+:CW_CMD_W] = commands[i];
      header[CW_HDR_LEN_LSB+:CW_LEN_W] = (i == 1) ? 32 : 8;
      header[CW_HDR_DST_ADDR_LSB+:CW_ADDR_W] = dst_page(1);
      header[CW_HDR_TAG_LSB+:CW_TAG_W] = 200 + i;
      header[CW_HDR_GEN_LSB+:CW_GEN_W] = 5;
      beats.delete();
      beats.push_back(header);
      beats.push_back(random_beat());
      if (i == 1) begin
        beats.push_back(random_beat());
        beats.push_back(random_beat());
      end
      $display("[%0d] inject packet type %0d with command %0d to node 1 ctx 3", cycle, types[i],
               commands[i]);
      model.expect_foreign(1, 200 + i, 5);
      model.counts[1].nack_tx++;
      model.counts[0].stale_drop++;
      u_switch.inject(1, 0, beats, cycle);
      tick(40);
      put(0, 1, 1, 1, src_page(i), dst_page(1), 100 + 200 * i);
    end
    wait_done();
    release_nack_watch = 0;

    // One UNSUPPORTED NACK for each, and nothing written
    $display("[%0d] %0d NACKs seen for the injected requests", cycle, release_nack_codes.size());
    if (release_nack_codes.size() != 3)
      tb_error($sformatf("%0d NACKs for 3 injected requests", release_nack_codes.size()));
    foreach (release_nack_codes[i])
      if (release_nack_codes[i] != ERR_UNSUPPORTED)
        tb_error($sformatf("NACK %0d carries %s, expected UNSUPPORTED", i,
                           err_name(release_nack_codes[i])));
    if (model.foreign_keys[1].size() != 0)
      tb_error($sformatf("%0d injected requests got no reply", model.foreign_keys[1].size()));
  endtask

  // Write a register of node 1 with the given byte strobes
  task automatic release_strobe_write(int unsigned addr, logic [31:0] data, logic [3:0] strobes);
    int ticket = g_node[1].u_reg.issue(1, addr, data, CW_AXI_RESP_OKAY, strobes);
    do tick(1); while (!g_node[1].u_reg.finished(ticket));
    void'(g_node[1].u_reg.result(ticket));
  endtask

  // Byte strobes on node 1's register writes
  task automatic test_release_register_strobes();
    int ctx = CW_NUM_CTX - 1;
    longint done_cycle;

    // Merge bytes into read-write registers
    $display("[%0d] partial writes of TIMEOUT, MSI_DATA and RING_READ", cycle);
    reg_write(1, reg_offset("CW_REG_TIMEOUT"), 32'h0000_1234);
    release_strobe_write(reg_offset("CW_REG_TIMEOUT"), 32'h0000_ab00, 4'b0010);
    release_expect(1, 0, reg_offset("CW_REG_TIMEOUT"), 0, CW_AXI_RESP_OKAY, 32'hab34, 32'hffff);
    release_strobe_write(reg_offset("CW_REG_TIMEOUT"), 32'hffff_ffcd, 4'b0001);
    release_expect(1, 0, reg_offset("CW_REG_TIMEOUT"), 0, CW_AXI_RESP_OKAY, 32'habcd, 32'hffff);
    release_strobe_write(reg_offset("CW_REG_TIMEOUT"), 32'hffff_ffff, 4'b0000);
    release_expect(1, 0, reg_offset("CW_REG_TIMEOUT"), 0, CW_AXI_RESP_OKAY, 32'habcd, 32'hffff);
    set_timeout(1, 0);
    reg_write(1, ctx_offset(ctx, "CW_CTX_MSI_DATA"), 32'h1122_3344);
    release_strobe_write(ctx_offset(ctx, "CW_CTX_MSI_DATA"), 32'haa00_00bb, 4'b1000);
    release_expect(1, 0, ctx_offset(ctx, "CW_CTX_MSI_DATA"), 0, CW_AXI_RESP_OKAY, 32'haa22_3344);
    reg_write(1, ctx_offset(ctx, "CW_CTX_RING_READ"), 32'h0000_1234);
    release_strobe_write(ctx_offset(ctx, "CW_CTX_RING_READ"), 32'h0000_5678, 4'b0010);
    release_expect(1, 0, ctx_offset(ctx, "CW_CTX_RING_READ"), 0, CW_AXI_RESP_OKAY, 32'h5634,
                   32'hffff);

    // Clear a counter only with a strobe set
    $display("[%0d] counter and first-error clears under strobes", cycle);
    for (int i = 0; i < 2; i++)
      db_raw(1, db_addr(0, 1, 1, CW_CMD_PUT), 0, CW_DB_AWSIZE, CW_AXI_BURST_INCR, 32'h0000_00ff,
             put_data(src_page(1), dst_page(0), 8));
    put(1, 0, 1, 1, src_page(2), dst_page(0), 0);
    wait_done(40000, 100);
    release_strobe_write(reg_offset("CW_REG_CNT_DB_REJECT"), 32'h0, 4'b0000);
    release_expect(1, 0, reg_offset("CW_REG_CNT_DB_REJECT"), 0, CW_AXI_RESP_OKAY, 2);
    release_strobe_write(reg_offset("CW_REG_CNT_DB_REJECT"), 32'h0, 4'b0100);
    release_expect(1, 0, reg_offset("CW_REG_CNT_DB_REJECT"), 0, CW_AXI_RESP_OKAY, 0);
    model.counts[1].db_reject = 0;

    // Clear the capture only with bit 31 under its strobe
    release_strobe_write(reg_offset("CW_REG_ERR_INFO"), 32'h8000_0000, 4'b0111);
    release_expect(1, 0, reg_offset("CW_REG_ERR_INFO"), 0, CW_AXI_RESP_OKAY, 32'h8000_0000,
                   32'h8000_0000);
    release_strobe_write(reg_offset("CW_REG_ERR_INFO"), 32'h8000_0000, 4'b1000);
    release_expect(1, 0, reg_offset("CW_REG_ERR_INFO"), 0, CW_AXI_RESP_OKAY, 0);
    clear_counters(1);

    // Start no command without a strobe, and take only the written lanes of one
    $display("[%0d] INV_CMD and TD_CMD under strobes", cycle);
    release_strobe_write(reg_offset("CW_REG_INV_CMD"), 32'h0000_0002, 4'b0000);
    release_strobe_write(reg_offset("CW_REG_TD_CMD"), 32'h0000_00fe, 4'b0000);
    tick(50);
    release_expect(1, 0, reg_offset("CW_REG_STATUS"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, reg_offset("CW_REG_INV_STATUS"), 0, CW_AXI_RESP_OKAY, 0);
    release_expect(1, 0, reg_offset("CW_REG_TD_STATUS"), 0, CW_AXI_RESP_OKAY, 0);
    model.teardown_begin(1, 254);
    release_strobe_write(reg_offset("CW_REG_TD_CMD"), 32'h0000_fffe, 4'b0001);
    wait_teardown(1, 254, 20000, done_cycle);
    release_expect(1, 0, reg_offset("CW_REG_TD_STATUS"), 0, CW_AXI_RESP_OKAY, 32'h0000_fe00,
                   32'h0000_ff03);

    // Run traffic through the node afterwards
    $display("[%0d] traffic after the partial writes", cycle);
    for (int i = 0; i < 40; i++) begin
      int src_node = $urandom_range(1);
      int dst_node = $urandom_range(1);
      random_command(src_node, dst_node, 16, 2);
    end
  endtask

  `CW_TB_TEST("release_registers", test_release_registers())
  `CW_TB_TEST("release_high_contexts", test_release_high_contexts())
  `CW_TB_TEST("release_tlb_capacity", test_release_tlb_capacity())
  `CW_TB_TEST("release_tlb_walks", test_release_tlb_walks())
  `CW_TB_TEST("release_payload_bursts", test_release_payload_bursts())
  `CW_TB_TEST("release_reset_ports", test_release_reset_ports())
  `CW_TB_TEST("release_unsupported", test_release_unsupported())
  `CW_TB_TEST("release_register_strobes", test_release_register_strobes())
