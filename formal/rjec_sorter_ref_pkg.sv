// Outcome of the checks that the sorter reference applies to a list.
package rjec_sorter_ref_pkg;

  typedef struct packed {
    logic from_event;
    logic no_jet_twice;
    logic ordered;
    logic ties_in_order;
    logic empty_zero;
    logic valid_count;
    logic count_matches;
    logic left_out_below;
  } sorter_checks_t;

endpackage
