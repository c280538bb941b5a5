Known issues
============

This list holds every test that fails today, every target that is missed, every feature or sign-off step that is not done, and the weaknesses found by reviews, probes and reasoning. ``make test`` reports a test listed under Failing tests as a known failure instead of counting it as failed, so the list must be kept exact.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - Reason


Missed targets and steps not run
--------------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - State and reason
   * - Layout (``make pnr``)
     - Not built. Placement and routing at the slow and fast corners, the routed-netlist equivalence check and the netlist simulation from X are release steps that have not been run. The figures in the synthesis results come from synthesis alone.
   * - Timing by ideal clocks
     - ``make synth`` meets 3.0 ns in both builds by the layout estimate (+45 ps requester, +23 ps bridge), but by ideal clocks before repair the requester misses by 161.6 ps (an allocation through the table's live vector into the timeout engine's expired map) and the bridge by 197.7 ps (``rst_n`` through WREADY into the write-data buffer's read-hold row). The paths and the RTL changes that would remove them are in the synthesis results. After two rounds of fixes these remain, and layout has not been run to show whether repair closes them.
   * - ``make coverage`` in CI
     - Not in CI. One run over every unit and top-level test took 37 minutes on a loaded 8-core machine, most of it compiling the coverage builds, so it is run by hand. Its last run gave 99.5% of lines and 98.0% of branches.
   * - Hold timing and the fast corner
     - Not run. Synthesis times the slow corner only.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Description
   * - Error log under bursts of timeouts
     - The table keeps one pending log record, which waits for a cycle in which the matcher leaves the context RAM port idle. A second timeout in that time is counted in LOG_OVERFLOW but not recorded, so ten timeouts a few cycles apart can leave only four to seven records.
   * - Free-tag count after a drain
     - TAG_COUNT's free count lags the release of a large drain by a few hundred cycles while the release queue pushes tags into the free list.
   * - Synthesis lint warnings on gated banks
     - Synthesis lint treats ``atl_clock_gate`` as a black box and then warns (278 times) that registers on a gated clock read registers of the same edge. Both simulators model the latch-based gate and the unit tests compare every gated bank with a model cycle by cycle, but the warning is not silenced and no gate-level simulation has confirmed it.
   * - Formal clock-gate model
     - The formal proof of the table replaces ``atl_clock_gate`` by a plain wire, because the latch model did not finish in 15 minutes. A fault in a bank's gate enable would not be found by the proof, only by simulation.
   * - Drain answers counted
     - A drain answer that is dropped (wrong marker, timed-out drain) is not counted in any register.
   * - Duplicate responses held very long
     - A copy of a response that arrives after its tag was allocated 16 more times matches the new request. The interface specification forbids such a copy, and nothing in the block can detect it.
   * - Timer RAM write data while idle
     - The timer RAM's write-data input is built from the current epoch and follows it while the block is idle. The RAM's write enable stays low, so its contents never change, but the wide input bus toggles with the epoch counters.
   * - Idle target scope
     - ``make idle_target`` measures the bridge build with one seed. Besides the timebase and epoch counters it excludes seven named nets that hold no state (the R and B ready inputs of the reorder buffer, which follow the testbench, and three combinational timer nets).
   * - Link credit floor
     - A write starts only when VC 0 holds one credit more than its beats, so the link layer must advertise at least 6 VC 0 credits.
