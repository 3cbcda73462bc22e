Known issues
============

Each line gives what is not met, not built or still open, and why. A test
that fails because of a design fault is kept in the suite and listed here.
No test of ``make test`` fails at present.

Requirements and specification
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Summary latency of sparse events
     - The requirement asks for every summary within 16 cycles after the
       event's last jet. A summary cannot leave before the word that closes
       its event has been seen, so for an event whose closing word comes more
       than 10 cycles after its last jet the bound holds from the closing word
       (S = 43 cycles) instead. Full 64-jet events meet the 16-cycle bound
       wherever their six idle cycles fall.
   * - Tables after reset
     - Table contents are not defined after a reset, and software must reload
       them before it writes RUN. An asynchronous reset can meet a table
       write or read at a RAM's clock edge, so the contents cannot be
       promised.
   * - APB transfer cut by reset
     - An access phase that started before reset was released is never
       answered, so the APB master must be reset with the block.

Layout
------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Hold repair
     - ``make pnr`` meets hold at both corners only after a second hold
       repair that adds about 61,700 buffers, nearly half of the routed cells.
       Most sit on input-port paths, whose 20 ps minimum delay is measured
       against an ideal clock while the clock tree takes about 390 ps at the
       slow corner, and on back-to-back delay registers. Timing the port
       delays on a clock that follows the tree passed with about 10,000 fewer
       cells in a trial but is not in the constraints yet. The hold margin at
       the fast corner is 11 ps.
   * - Layout checks
     - The only DRC is the router's own, because the platform has no sign-off
       DRC or LVS deck for ASAP7 and the RAM macros have no GDS. IR drop
       (73 mV worst on VDD at the slow corner) is reported but not checked
       against a limit. ``rst_ni`` has no port delay, because it is a false
       path.
   * - Netlist reset test
     - The reset test of the netlists uses the typical cell models without
       timing and the project's own models of the RAM macros.

Verification gaps
-----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Gap
     - Reason
   * - Framer proof payload
     - The framer proof checks the BX id of END beats and the BX id and index
       of JET beats. The other payload fields, the CRC and the fault pulses
       are checked by the unit and top-level tests only.
   * - Sorter proof size
     - The sorter is proved at four cells for events of up to six jets. Twelve
       cells and longer events are checked in simulation by the same
       properties bound into the sorter.
   * - Reset in proofs
     - Both proofs model reset at the clock edge, so an assertion of the
       reset between edges is covered by simulation only.
   * - Horner clamp flag
     - The flag term for a clamp inside the accumulator cannot be told apart
       at the ports from the final clamp of the response, because with 20-bit
       coefficients an inner clamp always ends in a clamped response. A fault
       that drops the inner term passes every test.
   * - STATUS timing
     - STATUS bits 1 and 2 are checked only where their expected value is
       stable for four edges either side, and the rise of CONFIG_ACTIVE only
       to within the polling period of the top-level test.
   * - Robustness campaign
     - The campaign runs in run mode with the timeout at 80 and 255 and no
       reset in mid-stream. Configuration-mode events, a timeout of 0 and
       resets are covered by the framing, configuration and reset tests.
   * - Counter saturation
     - A counter reaching 0xFFFFFFFF is tested in the register block's unit
       test by loading the counter, not at the top level.
   * - Coverage per build
     - Coverage is summed over all builds and instances, so a line missed in
       one build only is not shown.
   * - Random start on Verilator
     - Verilator draws the start value of a port and of its internal copies
       apart, so the first evaluation can show a clock edge. The testbenches
       set the clock and reset before the first evaluation to avoid it.
