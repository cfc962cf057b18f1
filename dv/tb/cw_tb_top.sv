// Two-node testbench top

`timescale 1ns / 1ps

module cw_tb_top
  import cw_tb_pkg::*;
  import cw_tb_model_pkg::*;
#(
    parameter int DB_ID_W = 8,
    parameter int PARTNER_REQ_FLITS = 64,
    parameter int PARTNER_RSP_FLITS = 16
);

  logic clk = 0;
  logic [NODES-1:0] rst_n;
  longint cycle = 0;
  longint cycle_limit = 3_000_000;
  string test_name;

  // Each test runs in a process of its own, started once the nodes are up. One process per test
  // keeps every generated coroutine small enough for the C++ compiler.
  bit test_names[string];
  bit test_go = 0;
  bit test_done = 0;
  int seed;
  int tb_errors = 0;

  cw_tb_model model;

  // Network wires between nodes and switch
  logic [NODES-1:0] eg_valid;
  logic [NODES-1:0][255:0] eg_data;
  logic [NODES-1:0] eg_vc;
  logic [NODES-1:0] eg_head;
  logic [NODES-1:0] eg_tail;
  logic [NODES-1:0] eg_abort;
  logic [NODES-1:0] eg_credit_valid;
  logic [NODES-1:0] eg_credit_vc;
  logic [NODES-1:0] in_valid;
  logic [NODES-1:0][255:0] in_data;
  logic [NODES-1:0] in_vc;
  logic [NODES-1:0] in_head;
  logic [NODES-1:0] in_tail;
  logic [NODES-1:0] in_abort;
  logic [NODES-1:0] in_credit_valid;
  logic [NODES-1:0] in_credit_vc;

  // Pin-level observations used by tests
  logic [NODES-1:0] db_aw_fire;
  logic [NODES-1:0] db_w_fire;
  logic [NODES-1:0] db_awvalid;
  logic [NODES-1:0] db_awready;
  logic [NODES-1:0] host_aw_new;
  logic [NODES-1:0] host_awvalid;
  logic [NODES-1:0] host_awready;
  logic [NODES-1:0][2:0] host_awid_client;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    model.cycle = cycle;
    model.msi_tick();
  end

  for (genvar n = 0; n < NODES; n++) begin : g_node
    logic [DB_ID_W-1:0] db_awid;
    logic [47:0] db_awaddr;
    logic [7:0] db_awlen;
    logic [2:0] db_awsize;
    logic [1:0] db_awburst;
    logic db_awvalid_w;
    logic db_awready_w;
    logic [255:0] db_wdata;
    logic [31:0] db_wstrb;
    logic db_wlast;
    logic db_wvalid;
    logic db_wready;
    logic [DB_ID_W-1:0] db_bid;
    logic [1:0] db_bresp;
    logic db_bvalid;
    logic db_bready;
    logic [DB_ID_W-1:0] db_arid;
    logic [47:0] db_araddr;
    logic [7:0] db_arlen;
    logic [2:0] db_arsize;
    logic [1:0] db_arburst;
    logic db_arvalid;
    logic db_arready;
    logic [DB_ID_W-1:0] db_rid;
    logic [255:0] db_rdata;
    logic [1:0] db_rresp;
    logic db_rlast;
    logic db_rvalid;
    logic db_rready;

    logic [15:0] reg_awaddr;
    logic reg_awvalid;
    logic reg_awready;
    logic [31:0] reg_wdata;
    logic [3:0] reg_wstrb;
    logic reg_wvalid;
    logic reg_wready;
    logic [1:0] reg_bresp;
    logic reg_bvalid;
    logic reg_bready;
    logic [15:0] reg_araddr;
    logic reg_arvalid;
    logic reg_arready;
    logic [31:0] reg_rdata;
    logic [1:0] reg_rresp;
    logic reg_rvalid;
    logic reg_rready;

    logic [6:0] axi_awid;
    logic [47:0] axi_awaddr;
    logic [7:0] axi_awlen;
    logic [2:0] axi_awsize;
    logic [1:0] axi_awburst;
    logic axi_awvalid;
    logic axi_awready;
    logic [255:0] axi_wdata;
    logic [31:0] axi_wstrb;
    logic axi_wlast;
    logic axi_wvalid;
    logic axi_wready;
    logic [6:0] axi_bid;
    logic [1:0] axi_bresp;
    logic axi_bvalid;
    logic axi_bready;
    logic [6:0] axi_arid;
    logic [47:0] axi_araddr;
    logic [7:0] axi_arlen;
    logic [2:0] axi_arsize;
    logic [1:0] axi_arburst;
    logic axi_arvalid;
    logic axi_arready;
    logic [6:0] axi_rid;
    logic [255:0] axi_rdata;
    logic [1:0] axi_rresp;
    logic axi_rlast;
    logic axi_rvalid;
    logic axi_rready;

    logic log_valid;
    logic [47:0] log_addr;
    logic [31:0] log_strb;
    logic [255:0] log_data;
    logic [6:0] log_id;
    logic log_error;

    cw_rma #(
        .DB_ID_W(DB_ID_W),
        .PARTNER_REQ_FLITS(PARTNER_REQ_FLITS),
        .PARTNER_RSP_FLITS(PARTNER_RSP_FLITS)
    ) u_rma (
        .clk(clk),
        .rst_n(rst_n[n]),
        .s_db_awid(db_awid),
        .s_db_awaddr(db_awaddr),
        .s_db_awlen(db_awlen),
        .s_db_awsize(db_awsize),
        .s_db_awburst(db_awburst),
        .s_db_awvalid(db_awvalid_w),
        .s_db_awready(db_awready_w),
        .s_db_wdata(db_wdata),
        .s_db_wstrb(db_wstrb),
        .s_db_wlast(db_wlast),
        .s_db_wvalid(db_wvalid),
        .s_db_wready(db_wready),
        .s_db_bid(db_bid),
        .s_db_bresp(db_bresp),
        .s_db_bvalid(db_bvalid),
        .s_db_bready(db_bready),
        .s_db_arid(db_arid),
        .s_db_araddr(db_araddr),
        .s_db_arlen(db_arlen),
        .s_db_arsize(db_arsize),
        .s_db_arburst(db_arburst),
        .s_db_arvalid(db_arvalid),
        .s_db_arready(db_arready),
        .s_db_rid(db_rid),
        .s_db_rdata(db_rdata),
        .s_db_rresp(db_rresp),
        .s_db_rlast(db_rlast),
        .s_db_rvalid(db_rvalid),
        .s_db_rready(db_rready),
        .s_reg_awaddr(reg_awaddr),
        .s_reg_awvalid(reg_awvalid),
        .s_reg_awready(reg_awready),
        .s_reg_wdata(reg_wdata),
        .s_reg_wstrb(reg_wstrb),
        .s_reg_wvalid(reg_wvalid),
        .s_reg_wready(reg_wready),
        .s_reg_bresp(reg_bresp),
        .s_reg_bvalid(reg_bvalid),
        .s_reg_bready(reg_bready),
        .s_reg_araddr(reg_araddr),
        .s_reg_arvalid(reg_arvalid),
        .s_reg_arready(reg_arready),
        .s_reg_rdata(reg_rdata),
        .s_reg_rresp(reg_rresp),
        .s_reg_rvalid(reg_rvalid),
        .s_reg_rready(reg_rready),
        .m_axi_awid(axi_awid),
        .m_axi_awaddr(axi_awaddr),
        .m_axi_awlen(axi_awlen),
        .m_axi_awsize(axi_awsize),
        .m_axi_awburst(axi_awburst),
        .m_axi_awvalid(axi_awvalid),
        .m_axi_awready(axi_awready),
        .m_axi_wdata(axi_wdata),
        .m_axi_wstrb(axi_wstrb),
        .m_axi_wlast(axi_wlast),
        .m_axi_wvalid(axi_wvalid),
        .m_axi_wready(axi_wready),
        .m_axi_bid(axi_bid),
        .m_axi_bresp(axi_bresp),
        .m_axi_bvalid(axi_bvalid),
        .m_axi_bready(axi_bready),
        .m_axi_arid(axi_arid),
        .m_axi_araddr(axi_araddr),
        .m_axi_arlen(axi_arlen),
        .m_axi_arsize(axi_arsize),
        .m_axi_arburst(axi_arburst),
        .m_axi_arvalid(axi_arvalid),
        .m_axi_arready(axi_arready),
        .m_axi_rid(axi_rid),
        .m_axi_rdata(axi_rdata),
        .m_axi_rresp(axi_rresp),
        .m_axi_rlast(axi_rlast),
        .m_axi_rvalid(axi_rvalid),
        .m_axi_rready(axi_rready),
        .m_net_valid(eg_valid[n]),
        .m_net_data(eg_data[n]),
        .m_net_vc(eg_vc[n]),
        .m_net_head(eg_head[n]),
        .m_net_tail(eg_tail[n]),
        .m_net_abort(eg_abort[n]),
        .s_net_credit_valid(eg_credit_valid[n]),
        .s_net_credit_vc(eg_credit_vc[n]),
        .s_net_valid(in_valid[n]),
        .s_net_data(in_data[n]),
        .s_net_vc(in_vc[n]),
        .s_net_head(in_head[n]),
        .s_net_tail(in_tail[n]),
        .s_net_abort(in_abort[n]),
        .m_net_credit_valid(in_credit_valid[n]),
        .m_net_credit_vc(in_credit_vc[n])
    );

    cw_tb_mem #(
        .NODE(n)
    ) u_mem (
        .clk(clk),
        .rst_n(rst_n[n]),
        .awid(axi_awid),
        .awaddr(axi_awaddr),
        .awlen(axi_awlen),
        .awsize(axi_awsize),
        .awburst(axi_awburst),
        .awvalid(axi_awvalid),
        .awready(axi_awready),
        .wdata(axi_wdata),
        .wstrb(axi_wstrb),
        .wlast(axi_wlast),
        .wvalid(axi_wvalid),
        .wready(axi_wready),
        .bid(axi_bid),
        .bresp(axi_bresp),
        .bvalid(axi_bvalid),
        .bready(axi_bready),
        .arid(axi_arid),
        .araddr(axi_araddr),
        .arlen(axi_arlen),
        .arsize(axi_arsize),
        .arburst(axi_arburst),
        .arvalid(axi_arvalid),
        .arready(axi_arready),
        .rid(axi_rid),
        .rdata(axi_rdata),
        .rresp(axi_rresp),
        .rlast(axi_rlast),
        .rvalid(axi_rvalid),
        .rready(axi_rready),
        .log_valid(log_valid),
        .log_addr(log_addr),
        .log_strb(log_strb),
        .log_data(log_data),
        .log_id(log_id),
        .log_error(log_error)
    );

    cw_tb_db_drv #(
        .NODE(n),
        .ID_W(DB_ID_W)
    ) u_db (
        .clk(clk),
        .rst_n(rst_n[n]),
        .awid(db_awid),
        .awaddr(db_awaddr),
        .awlen(db_awlen),
        .awsize(db_awsize),
        .awburst(db_awburst),
        .awvalid(db_awvalid_w),
        .awready(db_awready_w),
        .wdata(db_wdata),
        .wstrb(db_wstrb),
        .wlast(db_wlast),
        .wvalid(db_wvalid),
        .wready(db_wready),
        .bid(db_bid),
        .bresp(db_bresp),
        .bvalid(db_bvalid),
        .bready(db_bready),
        .arid(db_arid),
        .araddr(db_araddr),
        .arlen(db_arlen),
        .arsize(db_arsize),
        .arburst(db_arburst),
        .arvalid(db_arvalid),
        .arready(db_arready),
        .rid(db_rid),
        .rdata(db_rdata),
        .rresp(db_rresp),
        .rlast(db_rlast),
        .rvalid(db_rvalid),
        .rready(db_rready)
    );

    cw_tb_reg_drv #(
        .NODE(n)
    ) u_reg (
        .clk(clk),
        .rst_n(rst_n[n]),
        .awaddr(reg_awaddr),
        .awvalid(reg_awvalid),
        .awready(reg_awready),
        .wdata(reg_wdata),
        .wstrb(reg_wstrb),
        .wvalid(reg_wvalid),
        .wready(reg_wready),
        .bresp(reg_bresp),
        .bvalid(reg_bvalid),
        .bready(reg_bready),
        .araddr(reg_araddr),
        .arvalid(reg_arvalid),
        .arready(reg_arready),
        .rdata(reg_rdata),
        .rresp(reg_rresp),
        .rvalid(reg_rvalid),
        .rready(reg_rready)
    );

    // Export handshakes for measurements
    assign db_aw_fire[n] = db_awvalid_w && db_awready_w;
    assign db_w_fire[n] = db_wvalid && db_wready;
    assign db_awvalid[n] = db_awvalid_w;
    assign db_awready[n] = db_awready_w;
    assign host_awvalid[n] = axi_awvalid;
    assign host_awready[n] = axi_awready;
    assign host_awid_client[n] = axi_awid[6:4];

    logic aw_waiting;
    always @(posedge clk) aw_waiting <= rst_n[n] && axi_awvalid && !axi_awready;
    assign host_aw_new[n] = axi_awvalid && !aw_waiting;

    // Feed host writes to the scoreboard, ring entries and MSIs apart
    always @(posedge clk) begin
      if (rst_n[n] && axi_bvalid && axi_bready) model.axi_b(n, axi_bid);
      if (rst_n[n] && host_aw_new[n] && axi_awid[6:4] == 3'(CW_WR_CLIENT_NTF)) model.ntf_awvalid(n);
      if (rst_n[n] && axi_awvalid && axi_awready)
        model.axi_aw(n, axi_awid, axi_awaddr, int'(axi_awlen) + 1);
      if (log_valid && rst_n[n]) model.axi_w(n, log_id, log_addr, log_strb);
      if (log_valid && log_id[6:4] == 3'(CW_WR_CLIENT_NTF)) begin
        if (rst_n[n]) model.ntf_write(n, log_addr, log_strb, log_data, log_error);
      end else if (log_valid) begin
        model.host_write(n, log_addr, log_strb, log_data);
      end
    end

    // Tell the scoreboard of ERR_INFO clears and TD_CMD writes made at the register pins
    logic err_aw_taken;
    logic err_w_taken;
    logic [15:0] err_aw_addr;
    logic [31:0] err_w_data;
    logic [3:0] err_w_strb;

    int write_ctx[$];

    always @(posedge clk) begin
      if (!rst_n[n]) begin
        err_aw_taken = 0;
        err_w_taken = 0;
        write_ctx.delete();
      end else begin
        if (reg_awvalid && reg_awready) begin
          err_aw_taken = 1;
          err_aw_addr = reg_awaddr;
        end
        if (reg_wvalid && reg_wready) begin
          err_w_taken = 1;
          err_w_data = reg_wdata;
          err_w_strb = reg_wstrb;
        end
        if (err_aw_taken && err_w_taken) begin
          if (err_w_strb[3] && err_w_data[31] &&
              (err_aw_addr & 16'hfffc) == 16'(reg_offset("CW_REG_ERR_INFO")))
            model.capture_clear(n);

          // Queue the context of a TD_CMD write, or -1 for any other write
          if (err_w_strb != 0 && (err_aw_addr & 16'hfffc) == 16'(reg_offset("CW_REG_TD_CMD")))
            write_ctx.push_back(err_w_strb[0] ? int'(err_w_data[7:0]) : 0);
          else
            write_ctx.push_back(-1);
          err_aw_taken = 0;
          err_w_taken = 0;
        end

        // Report the B of an accepted TD_CMD write
        if (reg_bvalid && reg_bready && write_ctx.size() > 0) begin
          if (write_ctx[0] >= 0 && reg_bresp == CW_AXI_RESP_OKAY)
            model.teardown_answered(n, write_ctx[0]);
          void'(write_ctx.pop_front());
        end
      end
    end

    // Feed host read requests to the scoreboard
    always @(posedge clk)
      if (rst_n[n] && axi_arvalid && axi_arready)
        model.axi_ar(n, axi_araddr, int'(axi_arlen) + 1);

    // Feed egress beats to the scoreboard
    always @(posedge clk)
      if (rst_n[n] && eg_valid[n])
        model.egress_beat(n, eg_vc[n], eg_data[n], eg_head[n], eg_tail[n], eg_abort[n]);

    // Feed send headers at the ingress to the scoreboard
    always @(posedge clk)
      if (rst_n[n] && in_valid[n] && in_head[n] && in_vc[n] == CW_VC_REQ &&
          in_data[n][CW_HDR_TYPE_LSB+:4] == CW_PKT_SEND)
        if (model.send_arrival(n, in_data[n], u_switch.injected_sends[n] > 0))
          u_switch.injected_sends[n]--;

    // Feed reply headers at the ingress to the scoreboard
    always @(posedge clk)
      if (rst_n[n] && in_valid[n] && in_head[n] && in_vc[n] == CW_VC_RSP)
        model.reply_arrival(n, in_data[n]);

    // Track response lane writes until their B
    always @(posedge clk) begin
      if (rst_n[n] && axi_awvalid && axi_awready && axi_awid[6:4] == 3'(CW_WR_CLIENT_CMP_RSP))
        model.response_write_aw(n, int'(axi_awid[3:0]), axi_awaddr, int'(axi_awlen) + 1);
      if (rst_n[n] && axi_bvalid && axi_bready && axi_bid[6:4] == 3'(CW_WR_CLIENT_CMP_RSP))
        model.response_write_b(n, int'(axi_bid[3:0]));
    end
  end

  cw_tb_switch #(
      .PARTNER_REQ_FLITS(PARTNER_REQ_FLITS),
      .PARTNER_RSP_FLITS(PARTNER_RSP_FLITS)
  ) u_switch (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(eg_valid),
      .in_data(eg_data),
      .in_vc(eg_vc),
      .in_head(eg_head),
      .in_tail(eg_tail),
      .in_abort(eg_abort),
      .in_credit_valid(eg_credit_valid),
      .in_credit_vc(eg_credit_vc),
      .out_valid(in_valid),
      .out_data(in_data),
      .out_vc(in_vc),
      .out_head(in_head),
      .out_tail(in_tail),
      .out_abort(in_abort),
      .out_credit_valid(in_credit_valid),
      .out_credit_vc(in_credit_vc)
  );

  // Spare memory model for its own self-test, driven by the test
  logic check_rst_n = 0;
  logic [6:0] check_awid = '0;
  logic [47:0] check_awaddr = '0;
  logic check_awvalid = 0;
  logic check_awready;
  logic [255:0] check_wdata = '0;
  logic [31:0] check_wstrb = '0;
  logic check_wvalid = 0;
  logic check_wready;
  logic [6:0] check_bid;
  logic [1:0] check_bresp;
  logic check_bvalid;
  logic check_arready;
  logic [6:0] check_rid;
  logic [255:0] check_rdata;
  logic [1:0] check_rresp;
  logic check_rlast;
  logic check_rvalid;
  logic check_log_valid;
  logic [47:0] check_log_addr;
  logic [31:0] check_log_strb;
  logic [255:0] check_log_data;
  logic [6:0] check_log_id;
  logic check_log_error;
  logic [6:0] check_b_ids[$];

  cw_tb_mem #(
      .NODE(NODES)
  ) u_mem_check (
      .clk(clk),
      .rst_n(check_rst_n),
      .awid(check_awid),
      .awaddr(check_awaddr),
      .awlen(8'd0),
      .awsize(3'(CW_AXI_SIZE_32B)),
      .awburst(2'(CW_AXI_BURST_INCR)),
      .awvalid(check_awvalid),
      .awready(check_awready),
      .wdata(check_wdata),
      .wstrb(check_wstrb),
      .wlast(1'b1),
      .wvalid(check_wvalid),
      .wready(check_wready),
      .bid(check_bid),
      .bresp(check_bresp),
      .bvalid(check_bvalid),
      .bready(1'b1),
      .arid(7'd0),
      .araddr(48'd0),
      .arlen(8'd0),
      .arsize(3'(CW_AXI_SIZE_32B)),
      .arburst(2'(CW_AXI_BURST_INCR)),
      .arvalid(1'b0),
      .arready(check_arready),
      .rid(check_rid),
      .rdata(check_rdata),
      .rresp(check_rresp),
      .rlast(check_rlast),
      .rvalid(check_rvalid),
      .rready(1'b1),
      .log_valid(check_log_valid),
      .log_addr(check_log_addr),
      .log_strb(check_log_strb),
      .log_data(check_log_data),
      .log_id(check_log_id),
      .log_error(check_log_error)
  );

  always @(posedge clk) if (check_rst_n && check_bvalid) check_b_ids.push_back(check_bid);

  // Egress credit and wait tracking from the pins
  int egress_credits[NODES][2];
  bit egress_second[NODES][2];
  bit egress_open[NODES][2];
  int egress_gap[NODES];
  int egress_gap_max[NODES];
  int egress_stall[NODES];
  int egress_stall_max[NODES];
  longint egress_beats[NODES];

  always @(posedge clk) begin
    for (int n = 0; n < NODES; n++) begin
      if (!rst_n[n]) begin
        egress_credits[n][0] = PARTNER_REQ_FLITS;
        egress_credits[n][1] = PARTNER_RSP_FLITS;
        egress_second[n] = '{0, 0};
        egress_open[n] = '{0, 0};
        egress_gap[n] = 0;
        egress_stall[n] = 0;
      end else begin
        bit waiting;
        bit stalled;
        if (eg_credit_valid[n]) egress_credits[n][eg_credit_vc[n]]++;
        waiting = (egress_credits[n][0] > 0 &&
                   (model.request_expect[n].size() > 0 || egress_open[n][0])) ||
                  (egress_credits[n][1] > 0 && egress_open[n][1]);
        stalled = (egress_credits[n][0] > 0 && egress_open[n][0]) ||
                  (egress_credits[n][1] > 0 && egress_open[n][1]);
        if (eg_valid[n]) begin
          automatic int vc = int'(eg_vc[n]);
          egress_beats[n]++;
          if (!egress_second[n][vc]) begin
            egress_credits[n][vc]--;
            egress_open[n][vc] = 1;
          end
          if (egress_second[n][vc] && eg_tail[n]) egress_open[n][vc] = 0;
          egress_second[n][vc] = !egress_second[n][vc];
          egress_gap[n] = 0;
          egress_stall[n] = 0;
        end else begin
          egress_gap[n] = waiting ? egress_gap[n] + 1 : 0;
          egress_stall[n] = stalled ? egress_stall[n] + 1 : 0;
        end
        if (egress_gap[n] > egress_gap_max[n]) egress_gap_max[n] = egress_gap[n];
        if (egress_stall[n] > egress_stall_max[n]) egress_stall_max[n] = egress_stall[n];
      end
    end
  end

  // Check every doorbell W beat is taken after its AW
  longint aw_accepted_total[NODES];
  longint w_accepted_total[NODES];

  always @(negedge clk) begin
    for (int n = 0; n < NODES; n++) begin
      if (!rst_n[n]) begin
        aw_accepted_total[n] = 0;
        w_accepted_total[n] = 0;
      end else begin
        if (db_w_fire[n] && db_wlast_pin(n)) begin
          if (w_accepted_total[n] >= aw_accepted_total[n])
            tb_error($sformatf("node %0d doorbell W taken before its AW was accepted", n));
          w_accepted_total[n]++;
        end
        if (db_aw_fire[n]) aw_accepted_total[n]++;
      end
    end
  end

  function automatic bit db_wlast_pin(int n);
    return (n == 0) ? g_node[0].db_wlast : g_node[1].db_wlast;
  endfunction

  // Event times for latency and rate measurements
  longint w_fire_cycles[NODES][$];
  longint aw_fire_count[NODES];
  longint egress_head_cycles[NODES][$];
  longint egress_tail_cycles[NODES][$];
  longint ingress_tail_cycles[NODES][$];
  longint host_aw_cycles[NODES][$];
  longint ingress_rsp_head_cycles[NODES][$];
  longint ingress_rsp_tail_cycles[NODES][$];
  longint ingress_rsp_bytes[NODES];
  bit record_events = 0;

  always @(negedge clk) begin
    for (int n = 0; n < NODES; n++) begin
      if (rst_n[n] && db_aw_fire[n]) aw_fire_count[n]++;
      if (record_events && rst_n[n]) begin
        if (db_w_fire[n]) w_fire_cycles[n].push_back(cycle);
        if (eg_valid[n] && eg_head[n] && eg_vc[n] == CW_VC_REQ)
          egress_head_cycles[n].push_back(cycle);
        if (eg_valid[n] && eg_tail[n] && eg_vc[n] == CW_VC_REQ)
          egress_tail_cycles[n].push_back(cycle);
        if (in_valid[n] && in_tail[n] && in_vc[n] == CW_VC_REQ)
          ingress_tail_cycles[n].push_back(cycle);
        if (host_aw_new[n] && host_awid_client[n] == 3'(CW_WR_CLIENT_CMP_REQ))
          host_aw_cycles[n].push_back(cycle);
        if (in_valid[n] && in_head[n] && in_vc[n] == CW_VC_RSP &&
            in_data[n][CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] == CW_PKT_GET_RSP) begin
          ingress_rsp_head_cycles[n].push_back(cycle);
          ingress_rsp_bytes[n] += model.field(in_data[n], CW_HDR_LEN_LSB, CW_LEN_W);
        end
        if (in_valid[n] && in_tail[n] && in_vc[n] == CW_VC_RSP)
          ingress_rsp_tail_cycles[n].push_back(cycle);
      end
    end
  end

  function automatic void clear_events();
    for (int n = 0; n < NODES; n++) begin
      w_fire_cycles[n].delete();
      egress_head_cycles[n].delete();
      egress_tail_cycles[n].delete();
      ingress_tail_cycles[n].delete();
      host_aw_cycles[n].delete();
      ingress_rsp_head_cycles[n].delete();
      ingress_rsp_tail_cycles[n].delete();
      ingress_rsp_bytes[n] = 0;
    end
  endfunction

  // Reply tracking from the pins: each put owes its reply once its last data B is back
  bit track_replies = 0;
  int chunks_left[NODES][$];
  longint reply_owed[NODES][$];
  int reply_wait[NODES];
  int reply_wait_max[NODES];
  int request_starve[NODES];
  int request_starve_max[NODES];

  always @(negedge clk) begin
    for (int n = 0; n < NODES; n++) begin
      if (!rst_n[n] || !track_replies) begin
        chunks_left[n].delete();
        reply_owed[n].delete();
        reply_wait[n] = 0;
        request_starve[n] = 0;
      end else begin
        // Count data writes of each arriving put
        if (in_valid[n] && in_head[n] && in_vc[n] == CW_VC_REQ &&
            in_data[n][CW_HDR_TYPE_LSB+:4] inside {CW_PKT_PUT, CW_PKT_IMM_PUT}) begin
          automatic longint unsigned dst = model.field(in_data[n], CW_HDR_DST_ADDR_LSB, CW_ADDR_W);
          automatic int len = int'(model.field(in_data[n], CW_HDR_LEN_LSB, CW_LEN_W));
          if (in_data[n][CW_HDR_TYPE_LSB+:4] == CW_PKT_IMM_PUT) chunks_left[n].push_back(1);
          else chunks_left[n].push_back(int'(((dst + len - 1) >> 8) - (dst >> 8) + 1));
        end

        // Match data B responses in order
        if (g_node_bvalid(n) && g_node_bid(n) >> 4 == CW_WR_CLIENT_CMP_REQ) begin
          if (chunks_left[n].size() == 0) begin
            tb_error($sformatf("node %0d data B with no put outstanding", n));
          end else if (--chunks_left[n][0] == 0) begin
            void'(chunks_left[n].pop_front());
            reply_owed[n].push_back(cycle);
          end
        end

        // Send replies only after their last B
        if (eg_valid[n] && eg_head[n] && eg_vc[n] == CW_VC_RSP && put_reply(eg_data[n])) begin
          if (reply_owed[n].size() == 0) tb_error($sformatf("node %0d sent a reply before the last B of its put", n));
          else void'(reply_owed[n].pop_front());
          reply_wait[n] = 0;
        end else if (reply_owed[n].size() > 0 && egress_credits[n][1] > 0) begin
          reply_wait[n]++;
          if (reply_wait[n] > reply_wait_max[n]) reply_wait_max[n] = reply_wait[n];
        end

        // Watch for request packets starved by replies
        if (egress_open[n][0] && egress_credits[n][0] > 0 && eg_valid[n] && eg_vc[n] == CW_VC_RSP)
        begin
          request_starve[n]++;
          if (request_starve[n] > request_starve_max[n]) request_starve_max[n] = request_starve[n];
        end else if (eg_valid[n] && eg_vc[n] == CW_VC_REQ) begin
          request_starve[n] = 0;
        end
      end
    end
  end

  // ACK, or a NACK of the completer's request lane
  function automatic bit put_reply(logic [255:0] header);
    logic [2:0] cmd = header[CW_HDR_CMD_LSB+:CW_CMD_W];
    return header[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] == CW_PKT_ACK ||
        header[CW_HDR_TYPE_LSB+:CW_PKT_TYPE_W] == CW_PKT_NACK &&
        (cmd == CW_CMD_PUT || cmd == CW_CMD_IMM_PUT);
  endfunction

  function automatic bit g_node_bvalid(int n);
    return (n == 0) ? g_node[0].axi_bvalid && g_node[0].axi_bready :
        g_node[1].axi_bvalid && g_node[1].axi_bready;
  endfunction

  function automatic logic [6:0] g_node_bid(int n);
    return (n == 0) ? g_node[0].axi_bid : g_node[1].axi_bid;
  endfunction

  // Stop a hung test
  always @(posedge clk) begin
    if (cycle > cycle_limit) begin
      $display("[%0d] ERROR watchdog: test %s exceeded %0d cycles", cycle, test_name, cycle_limit);
      $display("FAIL %s", test_name);
      $finish;
    end
  end

  // Stop a failing test at the error limit. A broken design otherwise runs every later phase to
  // its own timeout, which takes minutes of wall time in a mutant run. The error counts never
  // fall, so +ERROR_LIMIT=1 (as the mutant runner gives) ends the run at its first error.
  int error_limit = 20;

  initial void'($value$plusargs("ERROR_LIMIT=%d", error_limit));

  always @(posedge clk) begin
    if (total_errors() >= error_limit) begin
      $display("[%0d] ERROR test %s stopped at %0d errors", cycle, test_name, total_errors());
      $display("FAIL %s", test_name);
      $finish;
    end
  end

  `include "cw_tb_util.svh"
  `include "cw_tb_tests.svh"
  `include "cw_tb_directed.svh"
  `include "cw_tb_gets.svh"
  `include "cw_tb_xlat.svh"
  `include "cw_tb_ntf.svh"
  `include "cw_tb_egress.svh"
  `include "cw_tb_review.svh"
  `include "cw_tb_teardown.svh"
  `include "cw_tb_cover.svh"
  `include "cw_tb_closure.svh"
  `include "cw_tb_release.svh"
  `include "cw_tb_rings.svh"
  `include "cw_tb_features.svh"
  `include "cw_tb_nodes.svh"
  `include "cw_tb_walks.svh"
  `include "cw_tb_credits.svh"
  `include "cw_tb_rules_ntf.svh"
  `include "cw_tb_rules_misc.svh"
  `include "cw_tb_rules_reg.svh"
  `include "cw_tb_send.svh"
  `include "cw_tb_send_review.svh"
  `include "cw_tb_send_perf.svh"
  `include "cw_tb_send_faults.svh"
  `include "cw_tb_backlog.svh"

  initial begin
    model = new();
    model.verbose = $test$plusargs("VERBOSE");
    rst_n = '0;
    for (int n = 0; n < NODES; n++) begin
      egress_gap_max[n] = 0;
      egress_stall_max[n] = 0;
      egress_beats[n] = 0;
      aw_fire_count[n] = 0;
      reply_wait_max[n] = 0;
      request_starve_max[n] = 0;
    end
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "put_sizes";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);

    // Refuse parameter values outside the specification's ranges
    if (DB_ID_W < 1 || PARTNER_REQ_FLITS < 16 || PARTNER_RSP_FLITS < 16)
      $fatal(1, "DB_ID_W %0d, PARTNER_REQ_FLITS %0d, PARTNER_RSP_FLITS %0d out of range", DB_ID_W,
             PARTNER_REQ_FLITS, PARTNER_RSP_FLITS);
    $display("DB_ID_W %0d, PARTNER_REQ_FLITS %0d, PARTNER_RSP_FLITS %0d", DB_ID_W,
             PARTNER_REQ_FLITS, PARTNER_RSP_FLITS);

    // Take the node numbers from +NODE0= and +NODE1=, 0 and 1 when not given
    begin
      int first = 0;
      int second = 1;
      void'($value$plusargs("NODE0=%d", first));
      void'($value$plusargs("NODE1=%d", second));
      if (first == second || first < 0 || second < 0 || first >= 1 << CW_NODE_W ||
          second >= 1 << CW_NODE_W)
        $fatal(1, "node numbers %0d and %0d must be distinct and below %0d", first, second,
               1 << CW_NODE_W);
      set_node_numbers(first, second);
      $display("node numbers %0d and %0d", first, second);
    end
    run_test(test_name);
  end

endmodule
