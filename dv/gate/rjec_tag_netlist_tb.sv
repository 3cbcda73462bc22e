// Top level of the jet tagger's cocotb tests on its netlist.
`timescale 1ns / 1ps

module rjec_tag_netlist_tb (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        s_axis_jet_tvalid_i,
    input  logic [63:0] s_axis_jet_tdata_i,
    input  logic        s_axis_jet_tlast_i,
    output logic        m_axis_tag_tvalid_o,
    output logic [63:0] m_axis_tag_tdata_o,
    output logic [11:0] m_axis_tag_tuser_o,
    output logic        m_axis_tag_tlast_o,
    input  logic        apb_psel_i,
    input  logic        apb_penable_i,
    input  logic        apb_pwrite_i,
    input  logic [13:0] apb_paddr_i,
    input  logic [31:0] apb_pwdata_i,
    input  logic [ 3:0] apb_pstrb_i,
    input  logic [ 2:0] apb_pprot_i,
    output logic [31:0] apb_prdata_o,
    output logic        apb_pready_o,
    output logic        apb_pslverr_o
);

  rjec_tag_top u_netlist (.*);

endmodule
