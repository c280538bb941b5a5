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
     - Missed after two attempts. Neither build has been detail-routed, so there is no DRC count and no sign-off at either corner. The requester build, laid out whole from an earlier netlist, missed after global routing by 304.2 ps of setup (``apb_prdata``) and 230.2 ps of hold (``apb_pready``, ``apb_pslverr``) with 484 tracks of routing overflow. Hold repair found the rows too full for 920 of its fixes. The bridge build was placed only. The APB outputs have since been registered in the RTL, but the layout has not been run again.
   * - Equivalence of the netlists (``make equiv_requester``, ``make equiv_bridge``)
     - Not passed. With ``rst_n`` named as the reset, ``make equiv_requester`` reported one difference, at ``wdata_in[63]`` of the first ``u_ort.u_ctx`` macro tile in the first cycle after reset (2,069 s, 8.2 GB). The checker marked its counterexample as incomplete and it has not been replayed in simulation, so it is not known whether the netlist is wrong or the reference leaves that write data open while the tile is not written. Earlier runs without the reset gave no answer within 2,100 s. ``make equiv_bridge`` was not run, because one run needs about 9 GB and the requester has not passed. The netlist simulation of both builds passes (``make gls_requester``, ``make gls_bridge``).
   * - Hold timing and the fast corner
     - Only the layout attempts above timed hold and the fast corner. No complete layout has met them.
   * - ``.ci/run`` time
     - The aim is about half an hour. ``.ci/run`` took 37 minutes (2,219 s) on 8 cores while two netlist simulations shared the machine. ``idle_target`` sets that time, because it runs its eight simulations (two builds, two seeds, before and after the idle window) one after another, 34 minutes in all. Running them in parallel would bring it near the next longest targets, the coverage model of the bridge build (19 minutes to compile) and ``perf_bridge`` (11 minutes).

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Description
   * - Ideal-clock slack between runs
     - The worst slack by ideal clocks in ``make synth`` moves by a few hundred picoseconds between runs, with the sizing that synthesis leaves on large nets before repair. One bridge run missed by 400.2 ps from ``u_ingress.u_pipe.s3`` through the allocation-time health lookup, and one requester run by 444 ps on ``rst_n`` paths into the table's state banks. The figures in the synthesis results come from the last run.
   * - Allocation held for a queued log record
     - When a tag whose error log record waits for its context goes back into the free list, the table offers no tag until that record has read its context. The wait is at most LOG_WAIT_LIMIT + 2 cycles per record, and while records wait under a steady stream of response headers the matcher takes 16 beats in 17 cycles.
   * - Free-tag count after a drain
     - TAG_COUNT's free count lags the release of a large drain by a few hundred cycles while the release queue pushes tags into the free list.
   * - Formal proofs of the reorder buffer and the completer
     - ``rob_safety`` and ``rob_progress`` are bounded at 11 and 14 cycles and ``completer_drain`` at 10. abc pdr did not finish and k-induction failed its induction step for lack of invariants over the lists, the walk and the output queues. The reorder-buffer harness uses 4 link tags and IDs 1 and 2 only. That every completer slot is eventually freed, and that one ID cannot starve another in the reorder buffer, are not proved.
   * - Formal clock-gate checks
     - The gate-enable proofs model ``atl_clock_gate`` as a wire and run at sizes where each gated unit has a single bank, so an enable that picks the wrong bank would not be found. The completer timer's gates are not checked.
   * - Coverage scope
     - ``make coverage`` leaves out ``perf``, ``perf_bridge``, ``timeout_window`` and ``idle_target``, which run only in ``make test``.
   * - Macro timing at the fast corner
     - The macros have one Liberty file each, so both layout corners use the same macro timing.
   * - Far-node reference after a reset
     - After a reset, or after a failed or timed-out inbound write, the far-node reference treats the written lines as unknown for the rest of the test, so later reads and the final memory check skip those lines.
   * - Duplicate responses held very long
     - A copy of a response that arrives after its tag was allocated 16 more times matches the new request. The interface specification forbids such a copy, and nothing in the block can detect it.
   * - Idle target scope
     - ``make idle_target`` measures both builds with seeds 1 and 2. Besides the timebase and epoch counters it excludes five named nets that hold no state: the R and B ready inputs of the reorder buffer, which follow the testbench, and the timer's combinational entry age.
   * - Link credit floor
     - A write starts only when VC 0 holds one credit more than its beats, so the link layer must advertise at least 6 VC 0 credits.
