// Reference headers, closes, writes and records of the menu unit's decision stages and line.
module rjec_menu_line_ref
  import rjec_cand_pkg::*;
  import rjec_menu_pkg::*;
#(
    localparam int unsigned Stages   = CountOffset - CondOffset,
    localparam int unsigned RamWidth = 64
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic        [  TimeWidth-1:0] cycle_i,
    input  logic                          header_i,          // path header, at h + 2
    input  logic                          close_i,           // close at the decision, c + 16
    input  line_addr_t                    close_addr_i,
    input  line_write_t                   write_i,
    input  logic                          watch_i,           // follow this write
    input  logic                          tvalid_i,
    input  logic        [RecordWidth-1:0] tdata_i,
    input  logic        [    BxWidth-1:0] tuser_i,
    input  logic                          tlast_i,
    input  line_addr_t                    mark_addr_i,
    input  line_addr_t                    read_addr_i,
    input  logic        [  LineDepth-1:0] expected_i,
    input  logic                          read_valid_i,      // read register of the line
    input  logic        [     Stages-1:0] stage_valid_i,     // decision stages, oldest last
    input  line_addr_t  [     Stages-1:0] stage_addr_i,
    input  logic        [   RamWidth-1:0] watched_lower_i,   // RAM words at watched_addr_o
    input  logic        [   RamWidth-1:0] watched_upper_i,
    input  logic        [   RamWidth-1:0] read_lower_i,      // RAM read data
    input  logic        [   RamWidth-1:0] read_upper_i,
    output line_addr_t                    watched_addr_o,
    output logic                          cycle_ok_o,
    output logic                          header_ok_o,
    output logic                          close_ok_o,
    output logic                          write_ok_o,
    output logic                          valid_ok_o,
    output logic                          last_ok_o,
    output logic                          record_ok_o,
    output logic                          write_free_ok_o,
    output logic                          read_stored_ok_o,
    output logic                          quiet_ok_o,
    output logic                          release_link_o,
    output logic                          address_link_o,
    output logic                          ages_link_o,
    output logic                          stages_link_o,
    output logic                          decision_link_o,
    output logic                          expected_link_o,
    output logic                          stored_link_o,
    output logic                          watched_link_o
);

  // AGES
  // The age of an entry is the current cycle count less its address, which
  // is e - h between edges e and e + 1 for the header transferred at h.
  localparam line_addr_t HeaderAge = line_addr_t'(PathOffset);
  localparam line_addr_t MarkedAge = line_addr_t'(PathOffset + 1);
  localparam line_addr_t FirstCloseAge = line_addr_t'(CondOffset);
  localparam line_addr_t LastCloseAge = line_addr_t'(SlotCycles + CondOffset - 1);
  localparam line_addr_t WrittenAge = line_addr_t'(CountOffset + 1);
  localparam line_addr_t ReadAge = line_addr_t'(OutputLatency - 3);
  localparam line_addr_t SendAge = line_addr_t'(OutputLatency - 1);

  line_addr_t now;
  line_addr_t close_age;
  line_addr_t send_addr;
  line_addr_t due_addr;
  logic       line_read;

  assign now = line_addr_t'(cycle_i);
  assign close_age = now - close_addr_i;
  assign send_addr = now - SendAge;
  assign due_addr = now - LastCloseAge;
  assign line_read = expected_i[read_addr_i];

  // RELEASE AND CYCLE COUNT
  logic                 released_q;
  logic [TimeWidth-1:0] cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= 1'b0;
    end else begin
      released_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    cycle_q <= cycle_i;
  end

  assign cycle_ok_o  = !released_q || cycle_i == cycle_q + 1'b1;
  assign header_ok_o = !header_i || released_q;

  // ENTRIES
  // Every bit of an address is cleared when its record is sent, so a header
  // 128 edges later finds it empty.
  typedef struct packed {
    logic       valid;
    line_addr_t addr;
  } stage_t;

  logic   [LineDepth-1:0] alive_q;  // header seen, record not yet sent
  logic   [LineDepth-1:0] closed_q;  // close taken by the decision
  logic   [LineDepth-1:0] written_q;  // write due from the decision
  logic   [LineDepth-1:0] stored_q;  // written at the line's port and not yet read
  stage_t [   Stages-1:0] stage_q;
  logic   [LineDepth-1:0] alive_d;
  logic   [LineDepth-1:0] closed_d;
  logic   [LineDepth-1:0] written_d;
  logic   [LineDepth-1:0] stored_d;
  stage_t                 write_due;

  assign write_due = stage_q[Stages-1];

  always_comb begin
    alive_d = alive_q;
    closed_d = closed_q;
    written_d = written_q;
    stored_d = stored_q;

    alive_d[send_addr] = 1'b0;
    closed_d[send_addr] = 1'b0;
    written_d[send_addr] = 1'b0;
    if (header_i) begin
      alive_d[now-HeaderAge] = 1'b1;
    end
    if (close_i) begin
      closed_d[close_addr_i] = 1'b1;
    end
    if (write_due.valid) begin
      written_d[write_due.addr] = 1'b1;
    end

    if (line_read) begin
      stored_d[read_addr_i] = 1'b0;
    end
    if (write_i.valid) begin
      stored_d[write_i.addr] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q   <= '0;
      closed_q  <= '0;
      written_q <= '0;
      stored_q  <= '0;
      stage_q   <= '0;
    end else begin
      alive_q <= alive_d;
      closed_q <= closed_d;
      written_q <= written_d;
      stored_q <= stored_d;
      stage_q[0] <= stage_t'({close_i, close_addr_i});
      stage_q[Stages-1:1] <= stage_q[Stages-2:0];
    end
  end

  // CLOSES
  // A close names a header that is still open at the close ages, and the
  // header at the last of them must close at this edge. Closes in any order
  // are allowed.
  logic due_open;

  assign due_open = alive_q[due_addr] && !closed_q[due_addr];

  assign close_ok_o = (!close_i || (alive_q[close_addr_i] && !closed_q[close_addr_i]
      && close_age >= FirstCloseAge && close_age <= LastCloseAge))
      && (!due_open || (close_i && close_addr_i == due_addr));

  // WATCHED RECORD
  // The record leaves with its zero fields cleared, whatever was written there.
  logic       watch;
  logic       watched_q;
  record_t    watched_record_q;
  line_addr_t watched_addr_q;
  line_addr_t watched_age;
  record_t    sent_record;

  always_comb begin
    sent_record = watched_record_q;
    sent_record.reserved_high = '0;
    sent_record.reserved_low = '0;
  end

  assign watch = write_i.valid && watch_i && !watched_q;
  assign watched_age = now - watched_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_q <= 1'b0;
    end else if (watch) begin
      watched_q <= 1'b1;
    end else if (watched_age == SendAge) begin
      watched_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch) begin
      watched_addr_q   <= write_i.addr;
      watched_record_q <= write_i.record;
    end
  end

  assign watched_addr_o = watched_addr_q;

  // PORT CHECKS
  assign write_ok_o = write_i.valid == write_due.valid
      && (!write_due.valid || write_i.addr == write_due.addr);
  assign valid_ok_o = tvalid_i == alive_q[send_addr];
  assign last_ok_o = tlast_i == tvalid_i;
  assign record_ok_o = !(watched_q && watched_age == SendAge)
      || (tdata_i == RecordWidth'(sent_record) && tuser_i == sent_record.bx);
  assign write_free_ok_o = !write_i.valid || !stored_q[write_i.addr];
  assign read_stored_ok_o = !line_read || stored_q[read_addr_i];
  assign quiet_ok_o = (rst_ni && released_q) || (!tvalid_i && !tlast_i);

  // LINKS
  // The line splits a record over two RAMs and leaves out its zero fields.
  logic [RamWidth-1:0] watched_lower;
  logic [RamWidth-1:0] watched_upper;

  assign watched_lower = {watched_record_q.passed, watched_record_q.fired};
  assign watched_upper = RamWidth'({
    watched_record_q.bx,
    watched_record_q.event_number,
    watched_record_q.restart,
    watched_record_q.flags,
    watched_record_q.evaluated,
    watched_record_q.accept
  });

  // In the first cycle after release every register still holds its reset
  // value.
  assign release_link_o = released_q || (expected_i == '0 && !read_valid_i
      && stage_valid_i == '0 && alive_q == '0 && closed_q == '0 && written_q == '0
      && stored_q == '0 && stage_q == '0 && !watched_q);

  assign address_link_o = !released_q
      || (mark_addr_i == now - HeaderAge && read_addr_i == now - ReadAge);

  logic [LineDepth-1:0] in_stage;
  logic [LineDepth-1:0] ages_ok;
  logic [LineDepth-1:0] expected_ok;
  logic [LineDepth-1:0] stored_ok;

  always_comb begin
    in_stage = '0;
    for (int unsigned j = 0; j < Stages; j++) begin
      if (stage_q[j].valid) begin
        in_stage[stage_q[j].addr] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < LineDepth; k++) begin
      line_addr_t age;
      age = now - line_addr_t'(k);
      ages_ok[k] = (!alive_q[k] || (age >= MarkedAge && age <= SendAge))
          && (!closed_q[k] || (alive_q[k] && age > FirstCloseAge))
          && (!alive_q[k] || closed_q[k] || age <= LastCloseAge)
          && (!written_q[k] || (closed_q[k] && age >= WrittenAge))
          && (!closed_q[k] || written_q[k] || in_stage[k]);
      expected_ok[k] = expected_i[k] == (alive_q[k] && age <= ReadAge);
      stored_ok[k] = stored_q[k] == (written_q[k] && age <= ReadAge);
    end
  end

  // A close moves one stage an edge, so stage j holds an age of
  // FirstCloseAge + 1 + j to LastCloseAge + 1 + j, and no two stages hold one
  // header.
  logic stages_ok;

  always_comb begin
    stages_ok = 1'b1;
    for (int unsigned j = 0; j < Stages; j++) begin
      line_addr_t age;
      age = now - stage_q[j].addr;
      if (stage_q[j].valid && !(alive_q[stage_q[j].addr] && closed_q[stage_q[j].addr]
          && !written_q[stage_q[j].addr] && age > FirstCloseAge + line_addr_t'(j)
          && age <= LastCloseAge + line_addr_t'(j + 1))) begin
        stages_ok = 1'b0;
      end
      for (int unsigned i = 0; i < j; i++) begin
        if (stage_q[i].valid && stage_q[j].valid && stage_q[i].addr == stage_q[j].addr) begin
          stages_ok = 1'b0;
        end
      end
    end
  end

  logic decision_ok;

  always_comb begin
    decision_ok = 1'b1;
    for (int unsigned j = 0; j < Stages; j++) begin
      if (stage_valid_i[j] != stage_q[j].valid
          || (stage_q[j].valid && stage_addr_i[j] != stage_q[j].addr)) begin
        decision_ok = 1'b0;
      end
    end
  end

  assign ages_link_o = &ages_ok;
  assign stages_link_o = stages_ok;
  assign decision_link_o = decision_ok;
  assign expected_link_o = &expected_ok && read_valid_i == alive_q[now-ReadAge-line_addr_t'(1)];
  assign stored_link_o = &stored_ok;
  assign watched_link_o = !watched_q || (alive_q[watched_addr_q] && written_q[watched_addr_q]
      && watched_age >= WrittenAge && watched_age <= SendAge
      && watched_lower_i == watched_lower && watched_upper_i == watched_upper
      && (watched_age != ReadAge + line_addr_t'(1)
          || (read_lower_i == watched_lower && read_upper_i == watched_upper)));

endmodule
