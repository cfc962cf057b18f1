// Skid buffer, registered valid and ready

module cw_skid #(
    parameter integer WIDTH = 8
) (
    clk,
    rst_n,
    s_valid,
    s_ready,
    s_data,
    m_valid,
    m_ready,
    m_data
);

  `include "cw_rma_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire s_valid;
  output wire s_ready;
  input wire [WIDTH-1:0] s_data;
  output wire m_valid;
  input wire m_ready;
  output wire [WIDTH-1:0] m_data;

  reg             out_valid_reg;
  reg [WIDTH-1:0] out_data_reg;
  reg             skid_valid_reg;
  reg [WIDTH-1:0] skid_data_reg;

  assign s_ready = !skid_valid_reg;
  assign m_valid = out_valid_reg;
  assign m_data  = out_data_reg;

  // Output stage and overflow stage
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else begin
      if (!out_valid_reg || m_ready) begin
        out_valid_reg  <= skid_valid_reg || s_valid;
        skid_valid_reg <= 1'b0;
      end else if (s_valid && s_ready) begin
        skid_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!out_valid_reg || m_ready) begin
      out_data_reg <= skid_valid_reg ? skid_data_reg : s_data;
    end
    if (s_valid && s_ready && out_valid_reg && !m_ready) begin
      skid_data_reg <= s_data;
    end
  end

endmodule
