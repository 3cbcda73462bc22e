// Reset of the cone finder's netlist from an unknown state, with idle and unknown inputs.
`timescale 1ns / 1ps

module rjec_cone_reset_tb;
  localparam int ResetCycles = 16;
  localparam int WatchCycles = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Control outputs
  wire jet_tvalid, jet_tlast, tau_tvalid, tau_tlast, apb_pready, apb_pslverr;
  wire [63:0] jet_tdata, tau_tdata;
  wire [11:0] jet_tuser, tau_tuser;
  wire [31:0] apb_prdata;

  // Valid and select inputs are idle, every data input is unknown
  rjec_cone_top dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .s_axis_cand_tvalid_i(1'b0),
      .s_axis_cand_tdata_i ({64{1'bx}}),
      .s_axis_cand_tlast_i (1'bx),
      .m_axis_jet_tvalid_o (jet_tvalid),
      .m_axis_jet_tdata_o  (jet_tdata),
      .m_axis_jet_tuser_o  (jet_tuser),
      .m_axis_jet_tlast_o  (jet_tlast),
      .m_axis_tau_tvalid_o (tau_tvalid),
      .m_axis_tau_tdata_o  (tau_tdata),
      .m_axis_tau_tuser_o  (tau_tuser),
      .m_axis_tau_tlast_o  (tau_tlast),
      .apb_psel_i          (1'b0),
      .apb_penable_i       (1'b0),
      .apb_pwrite_i        (1'bx),
      .apb_paddr_i         ({12{1'bx}}),
      .apb_pwdata_i        ({32{1'bx}}),
      .apb_pstrb_i         (4'bx),
      .apb_pprot_i         (3'bx),
      .apb_prdata_o        (apb_prdata),
      .apb_pready_o        (apb_pready),
      .apb_pslverr_o       (apb_pslverr)
  );

  always #1.0415 clk = ~clk;

  int unknown_cycles = 0;

  initial begin
    repeat (ResetCycles) @(posedge clk);
    #0.2 rst_n = 1'b1;

    repeat (WatchCycles) begin
      @(negedge clk);
      if ($isunknown({jet_tvalid, jet_tlast, tau_tvalid, tau_tlast, apb_pready, apb_pslverr})) begin
        unknown_cycles++;
        if (unknown_cycles <= 4) begin
          $display("%t unknown control output: jet %b%b tau %b%b apb %b%b", $time, jet_tvalid,
                   jet_tlast, tau_tvalid, tau_tlast, apb_pready, apb_pslverr);
        end
      end
    end

    if (unknown_cycles > 0) begin
      $error("control outputs unknown in %0d of %0d cycles after reset", unknown_cycles,
             WatchCycles);
    end else begin
      $display("control outputs known in all %0d cycles after reset", WatchCycles);
    end
    $finish;
  end
endmodule
