// RAM FIFO checker

module cw_ram_fifo_chk #(
    parameter integer WIDTH    = 8,
    parameter integer DEPTH    = 64,
    parameter integer CNT_W    = 7,
    parameter integer PREFETCH = 3,
    parameter integer SLOTS    = 3
) (
    clk,
    rst_n,
    s_valid,
    s_ready,
    s_data,
    m_valid,
    m_ready,
    m_data,
    count,
    ram_read,
    write,
    slot_valid_reg
);

  `include "cw_rma_defs.vh"

  localparam integer WAIT_MAX = 2;

  input wire clk;
  input wire rst_n;
  input wire s_valid;
  input wire s_ready;
  input wire [WIDTH-1:0] s_data;
  input wire m_valid;
  input wire m_ready;
  input wire [WIDTH-1:0] m_data;
  input wire [CNT_W-1:0] count;
  input wire ram_read;
  input wire write;
  input wire [SLOTS-1:0] slot_valid_reg;

  // Entries past the RAM: the slots and the read in flight, or the head alone
  logic read_pending_reg;
  int unsigned staged;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_pending_reg <= 1'b0;
    end else begin
      read_pending_reg <= ram_read;
    end
  end

  assign staged = (PREFETCH > 0) ? $countones(
      slot_valid_reg
  ) + 32'(read_pending_reg) : 32'(slot_valid_reg[0]);

  // Model the accepted entries
  // The model updates in program order within an edge, so blocking
  // assignments are intended here.
  /* verilator lint_off BLKSEQ */
  logic [WIDTH-1:0] stored[$];
  int unsigned waited;

  always @(posedge clk) begin
    if (!rst_n) begin
      stored.delete();
      waited = 0;
    end else begin
      if ($past(rst_n)) begin
        assert (stored.size() == 32'(count) + staged)
        else
          $error(
              "cw_ram_fifo_chk: %0d entries held, %0d in the RAM and %0d staged",
              stored.size(),
              count,
              staged
          );
      end

      // Count the cycles an entry is held with no head shown
      if ((stored.size() > 0) && !m_valid) begin
        waited = waited + 1;
      end else begin
        waited = 0;
      end
      assert (waited <= WAIT_MAX)
      else $error("cw_ram_fifo_chk: an entry has waited %0d cycles for the head", waited);

      if (m_valid && m_ready) begin
        assert (stored.size() > 0)
        else $error("cw_ram_fifo_chk: pop from an empty FIFO");
        if (stored.size() > 0) begin
          assert (m_data == stored[0])
          else $error("cw_ram_fifo_chk: popped entry differs from the oldest push");
          void'(stored.pop_front());
        end
      end
      if (s_valid && s_ready) begin
        stored.push_back(s_data);
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Bound the RAM and keep the slots packed
  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);
  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_ready == (32'(count) < DEPTH));
  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> 32'(count) < DEPTH);
  a_read_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> count != '0);
  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot_valid_reg & (slot_valid_reg + 1'b1)) == '0);

  // Hold a waiting head and a refused push
  a_head_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));
  a_push_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid && !s_ready |=> s_valid && $stable(
      s_data
  ));

  // Leave reset empty
  a_reset_empty :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !m_valid && (count == '0) && s_ready && !ram_read);

endmodule

bind cw_ram_fifo cw_ram_fifo_chk #(
    .WIDTH   (WIDTH),
    .DEPTH   (DEPTH),
    .CNT_W   (CNT_W),
    .PREFETCH(PREFETCH),
    .SLOTS   (SLOTS)
) u_cw_ram_fifo_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_valid       (s_valid),
    .s_ready       (s_ready),
    .s_data        (s_data),
    .m_valid       (m_valid),
    .m_ready       (m_ready),
    .m_data        (m_data),
    .count         (count),
    .ram_read      (ram_read),
    .write         (write),
    .slot_valid_reg(slot_valid_reg)
);
