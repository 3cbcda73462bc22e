// Reset of the weighting unit's netlist from an unknown state, with idle and unknown inputs.
`timescale 1ns / 1ps

module rjec_puw_reset_tb;
  localparam int ResetCycles = 16;
  localparam int WatchCycles = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Control outputs
  wire cand_tvalid, cand_tlast, vtx_tvalid, vtx_tlast, apb_pready, apb_pslverr;
  wire [63:0] cand_tdata;
  wire [95:0] vtx_tdata;
  wire [11:0] cand_tuser, vtx_tuser;
  wire [31:0] apb_prdata;

  // Valid and select inputs are idle, every data input is unknown
  rjec_puw_top dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .s_axis_cand_tvalid_i(1'b0),
      .s_axis_cand_tdata_i ({64{1'bx}}),
      .s_axis_cand_tlast_i (1'bx),
      .m_axis_cand_tvalid_o(cand_tvalid),
      .m_axis_cand_tdata_o (cand_tdata),
      .m_axis_cand_tuser_o (cand_tuser),
      .m_axis_cand_tlast_o (cand_tlast),
      .m_axis_vtx_tvalid_o (vtx_tvalid),
      .m_axis_vtx_tdata_o  (vtx_tdata),
      .m_axis_vtx_tuser_o  (vtx_tuser),
      .m_axis_vtx_tlast_o  (vtx_tlast),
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
      if ($isunknown(
              {cand_tvalid, cand_tlast, vtx_tvalid, vtx_tlast, apb_pready, apb_pslverr}
          )) begin
        unknown_cycles++;
        if (unknown_cycles <= 4) begin
          $display("%t unknown control output: cand %b%b vtx %b%b apb %b%b", $time, cand_tvalid,
                   cand_tlast, vtx_tvalid, vtx_tlast, apb_pready, apb_pslverr);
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
