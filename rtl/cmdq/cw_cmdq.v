// Command queue

module cw_cmdq #(
    parameter integer DEPTH = 512
) (
    input wire clk,
    input wire rst_n,

    // Slot reservation and push
    input  wire         s_reserve,
    input  wire         s_release,
    output wire         s_space,
    input  wire         s_cmd_valid,
    input  wire [164:0] s_cmd_data,

    // Pop
    output wire         m_cmd_valid,
    input  wire         m_cmd_ready,
    output wire [164:0] m_cmd_data
);
endmodule
