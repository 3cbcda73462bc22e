Known issues
============

Each line gives what is not met, not built or still open, and why. A test
that fails because of a design fault is kept in the suite and listed here.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Summary latency for sparse events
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
   * - Place and route not run
     - ``make pnr`` (layout, equivalence of the routed netlist, a netlist
       simulation from an unknown state) is not built yet. Only ``make synth``
       has been run, which times the synthesized netlist by its own layout
       estimate.
   * - Netlist simulation and equivalence
     - The synthesized netlist has not been simulated, and no equivalence
       check of it against the RTL has been run.
