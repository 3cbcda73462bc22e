// Fixed delay line of Depth register stages, with or without reset.
module rjec_delay #(
    parameter int unsigned Width = 1,
    parameter int unsigned Depth = 1,
    parameter bit          Reset = 1'b0
) (
    input  logic             clk_i,
    // Delay lines built without reset leave it unread.
    // verilator lint_off UNUSEDSIGNAL
    input  logic             rst_ni,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  if (Depth == 0) begin : g_wire
    assign data_o = data_i;
  end else begin : g_stages
    logic [Width-1:0] stage_q[Depth];

    if (Reset) begin : g_reset
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          for (int unsigned i = 0; i < Depth; i++) begin
            stage_q[i] <= '0;
          end
        end else begin
          stage_q[0] <= data_i;
          for (int unsigned i = 1; i < Depth; i++) begin
            stage_q[i] <= stage_q[i-1];
          end
        end
      end
    end else begin : g_plain
      always_ff @(posedge clk_i) begin
        stage_q[0] <= data_i;
        for (int unsigned i = 1; i < Depth; i++) begin
          stage_q[i] <= stage_q[i-1];
        end
      end
    end

    assign data_o = stage_q[Depth-1];
  end

endmodule
