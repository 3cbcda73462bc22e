// Reference schedule of the menu unit's pair array, built from the path beats alone.
module rjec_menu_pairs_ref
  import rjec_cand_pkg::*;
  import rjec_menu_pkg::*;
#(
    parameter int unsigned TagWidth = 4
) (
    input logic clk_i,
    input logic rst_ni,
    // The sums and the object data are read by other units.
    // verilator lint_off UNUSEDSIGNAL
    input path_t path_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic watch_i,  // watch the event of this header
    input logic [ObjectIndexWidth-1:0] first_i,  // watched pair (j, k)
    input logic [ObjectIndexWidth-1:0] second_i,
    // Pair array, read by name
    input logic [NumCells-1:0] start_i,
    input logic [NumCells-1:0][ObjectIndexWidth-1:0] start_index_i,
    input logic [NumCells-1:0] held_i,
    input logic [NumCells-1:0] cell_valid_i,
    input logic [NumCells-1:0][NumPairConds-1:0] cell_pass_i,
    input logic [TagWidth-1:0] tag_i,
    input logic or_valid_i,
    input logic [TagWidth-1:0] or_tag_i,
    input logic close_valid_i,
    input logic [TagWidth-1:0] close_tag_i,
    input logic [TagWidth-1:0] open_tag_i,
    input logic [NumPairConds-1:0] accumulated_i,
    input close_info_t close_i,
    input logic [NumPairConds-1:0] pair_i,
    // Checks
    output logic watch_ready_o,  // no watched event in flight
    output logic path_ok_o,
    output logic start_ok_o,
    output logic pair_once_ok_o,
    output logic cell_result_ok_o,
    output logic result_ok_o,
    output logic tag_ok_o,
    output logic close_ok_o,
    output logic pair_ok_o,
    output logic separate_ok_o,
    output logic held_link_o,
    output logic tag_link_o,
    output logic accumulated_link_o,
    output logic pair_count_link_o,
    output logic line_link_o,
    // Watched event at three stages, for the symbolic pass bits
    output logic valid_watched_o,  // at the cells' valid
    output logic [ObjectIndexWidth-1:0] valid_index_o,
    output logic acc_watched_o,  // at the accumulators
    output logic [ObjectIndexWidth-1:0] acc_count_o,
    output logic [NumPairConds-1:0] acc_o,
    output logic out_watched_o,  // at close_o
    output logic [ObjectIndexWidth-1:0] out_count_o,
    // Covers
    output logic all_cells_o,
    output logic header_close_o,
    output logic short_event_o,
    output logic event_open_o
);

  // STAGES
  // line_q[n] holds the beat that path_i held n + 1 cycles before, so stage n
  // lines up with the array's registers loaded n + 1 edges after the beat.
  localparam int unsigned BroadcastStage = 0;
  localparam int unsigned HeldStage = 1;
  localparam int unsigned ValidStage = 5;  // cell's valid line output
  localparam int unsigned CellStage = 6;  // cell's pass register
  localparam int unsigned OrStage = 7;  // OR register and close line output
  localparam int unsigned AccStage = 8;  // accumulators and take register
  localparam int unsigned OutStage = 12;  // close_o and pair_o
  localparam int unsigned Stages = OutStage + 1;
  localparam int unsigned TakeStages = OutStage - AccStage + 1;
  localparam int unsigned CloseDataWidth = $bits(close_info_t) - 1;

  typedef logic [ObjectIndexWidth-1:0] count_t;

  typedef struct packed {
    logic                header;
    logic                object;
    count_t              index;
    logic                close;
    logic                open;           // an event is open after the beat
    count_t              count;          // objects held in the cells after the beat
    count_t              closed_count;   // objects of the event the beat closes
    logic                short_close;    // closes an event opened on the edge before
    logic [TagWidth-1:0] tag;            // headers since reset
    logic [TagWidth-1:0] next_tag;       // tag of the event after the last close
    logic                watched;        // the watched event is open after the beat
    logic                watched_close;  // the beat closes the watched event
  } beat_t;

  localparam beat_t ResetBeat = '{next_tag: TagWidth'(1), default: '0};

  // BEAT LINE
  beat_t [Stages-1:0] line_q;
  beat_t              beat;
  logic               watch_ready;

  assign watch_ready_o = watch_ready;

  always_comb begin
    watch_ready = 1'b1;
    for (int unsigned n = 0; n < Stages; n++) begin
      if (line_q[n].watched || line_q[n].watched_close) begin
        watch_ready = 1'b0;
      end
    end
  end

  always_comb begin
    beat.header = path_i.header;
    beat.object = path_i.object.valid;
    beat.index = path_i.object.index;
    beat.close = path_i.close.valid;
    beat.open = path_i.header || (line_q[0].open && !path_i.close.valid);
    beat.count = path_i.header ? '0 : line_q[0].count + count_t'(path_i.object.valid);
    beat.closed_count = line_q[0].count;
    beat.short_close = path_i.close.valid && line_q[0].header;
    beat.tag = line_q[0].tag + TagWidth'(path_i.header);
    beat.next_tag = path_i.close.valid ? line_q[0].tag + 1'b1 : line_q[0].next_tag;
    beat.watched       = (path_i.header && watch_i && watch_ready)
        || (line_q[0].watched && !path_i.close.valid);
    beat.watched_close = path_i.close.valid && line_q[0].watched;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned n = 0; n < Stages; n++) begin
        line_q[n] <= ResetBeat;
      end
    end else begin
      line_q[0] <= beat;
      for (int unsigned n = 1; n < Stages; n++) begin
        line_q[n] <= line_q[n-1];
      end
    end
  end

  // Between closes the next tag is that of the open event, or of the next
  // header when none is open.
  logic [Stages-1:0] line_ok;

  always_comb begin
    for (int unsigned n = 0; n < Stages; n++) begin
      line_ok[n] = line_q[n].next_tag == line_q[n].tag + TagWidth'(!line_q[n].open)
          && line_q[n].count <= count_t'(MaxObjects) && (line_q[n].open || !line_q[n].watched);
    end
  end

  assign line_link_o = &line_ok;

  logic [Stages-1:0][CloseDataWidth-1:0] close_data_q;

  always_ff @(posedge clk_i) begin
    close_data_q[0] <= path_i.close[CloseDataWidth-1:0];
    for (int unsigned n = 1; n < Stages; n++) begin
      close_data_q[n] <= close_data_q[n-1];
    end
  end

  // FRONT CONTRACT
  // Objects are numbered from 0 after their header, at most 20 to an event. A
  // close ends an open event, and a header that meets an open event closes it.
  assign path_ok_o = (!beat.object || (!beat.header && !beat.close && line_q[0].open
      && beat.index == line_q[0].count && line_q[0].count < count_t'(MaxObjects)))
      && (!beat.close || line_q[0].open) && (!beat.header || !line_q[0].open || beat.close);

  // PAIR STARTS AND RESULTS
  // Cell j pairs with every object of index k > j, so a pair (j, k) starts
  // when object k is in the broadcast register and leaves the cell 6 edges
  // later.
  logic [NumCells-1:0] start_ok;
  logic [NumCells-1:0] cell_ok;
  logic [NumCells-1:0] held_ok;
  logic [NumPairConds-1:0] cell_or;

  always_comb begin
    cell_or = '0;
    for (int unsigned j = 0; j < NumCells; j++) begin
      start_ok[j] = start_i[j] == (line_q[BroadcastStage].object
          && line_q[BroadcastStage].index > count_t'(j));
      cell_ok[j] = cell_valid_i[j] == (line_q[CellStage].object
          && line_q[CellStage].index > count_t'(j));
      held_ok[j] = held_i[j] == (count_t'(j) < line_q[HeldStage].count);
      if (line_q[CellStage].object && line_q[CellStage].index > count_t'(j)) begin
        cell_or = cell_or | cell_pass_i[j];
      end
    end
  end

  assign start_ok_o = &start_ok;
  assign cell_result_ok_o = &cell_ok;
  assign held_link_o = &held_ok;
  assign result_ok_o = or_valid_i == (line_q[OrStage].object && line_q[OrStage].index != '0);

  // EVENT RESULT
  // The results of an event's objects are ORed in path order and the close
  // takes them, so every object before the close counts and none after it.
  logic [NumPairConds-1:0]                   or_q;
  logic [NumPairConds-1:0]                   acc_q;
  logic [  TakeStages-1:0][NumPairConds-1:0] take_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      or_q  <= '0;
      acc_q <= '0;
    end else begin
      or_q  <= cell_or;
      acc_q <= line_q[OrStage].close ? '0 : acc_q | or_q;
    end
  end

  always_ff @(posedge clk_i) begin
    take_q[0] <= acc_q;
    for (int unsigned n = 1; n < TakeStages; n++) begin
      take_q[n] <= take_q[n-1];
    end
  end

  assign accumulated_link_o = accumulated_i == acc_q && (line_q[AccStage].open || acc_q == '0);
  assign separate_ok_o = close_valid_i == line_q[OrStage].close && !(close_valid_i && or_valid_i);

  // CLOSE
  assign close_ok_o = close_i.valid == line_q[OutStage].close
      && (!close_i.valid || close_i[CloseDataWidth-1:0] == close_data_q[OutStage]);
  assign pair_ok_o = !close_i.valid || pair_i == take_q[TakeStages-1];

  // EVENT TAGS
  assign tag_ok_o = (!or_valid_i || or_tag_i == open_tag_i)
      && (!close_valid_i || close_tag_i == open_tag_i);
  assign tag_link_o = tag_i == line_q[BroadcastStage].tag
      && open_tag_i == line_q[AccStage].next_tag;

  // WATCHED PAIR
  // Starts of cell j with object k are counted while the broadcast register
  // holds an object of the watched event.
  logic   [1:0] starts_q;
  logic         watched_start;
  count_t       watched_index;

  always_comb begin
    watched_start = 1'b0;
    watched_index = '0;
    for (int unsigned j = 0; j < NumCells; j++) begin
      if (count_t'(j) == first_i) begin
        watched_start = start_i[j];
        watched_index = start_index_i[j];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starts_q <= '0;
    end else if (line_q[BroadcastStage].header && line_q[BroadcastStage].watched) begin
      starts_q <= '0;
    end else if (watched_start && watched_index == second_i && line_q[BroadcastStage].object
                 && line_q[BroadcastStage].watched && starts_q != '1) begin
      starts_q <= starts_q + 1'b1;
    end
  end

  function automatic logic [1:0] starts_due(count_t count);
    return {1'b0, first_i < second_i && second_i < count};
  endfunction

  assign pair_once_ok_o = !line_q[HeldStage].watched_close || starts_q == starts_due(
      line_q[HeldStage].closed_count
  );
  assign pair_count_link_o = !line_q[HeldStage].watched || starts_q == starts_due(
      line_q[HeldStage].count
  );

  // STAGE VIEWS AND COVERS
  assign valid_watched_o = line_q[ValidStage].object && line_q[ValidStage].watched;
  assign valid_index_o = line_q[ValidStage].index;
  assign acc_watched_o = line_q[AccStage].watched;
  assign acc_count_o = line_q[AccStage].count;
  assign acc_o = acc_q;
  assign out_watched_o = close_i.valid && line_q[OutStage].watched_close;
  assign out_count_o = line_q[OutStage].closed_count;

  assign all_cells_o = &cell_valid_i;
  assign header_close_o = close_i.valid && line_q[OutStage].header && line_q[OutStage-1].object;
  assign short_event_o = close_i.valid && line_q[OutStage].short_close;
  assign event_open_o = line_q[BroadcastStage].open;

endmodule
