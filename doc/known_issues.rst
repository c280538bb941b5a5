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
     - Missed after two attempts on the current RTL. The requester build was laid out whole twice. The first run stopped in global routing on congestion (2,018 tracks of overflow at the macro band along one core edge). The second, with a 30 % core, a 10 um core margin and a routability target of 70 %, finished global routing with 937 tracks of overflow, setup met by 315.2 ps and hold missed by 6.0 ps (at an input port into a macro), but detailed routing ended with 7,555 violations, almost all on M4, and unrouted nets. The bridge build was not laid out. No build has sign-off figures at either corner.
   * - Equivalence of the netlists (``make equiv_requester``, ``make equiv_bridge``)
     - Not passed. On the synthesized requester netlist the check reported one difference, at ``wdata_in[63]`` of the first ``u_ort.u_ctx`` tile in the first cycle after reset, and left 418,106 compare points undecided when its budget of 3,600 s ran out (9.8 GB). Replayed in the simulator, the RTL shows X on that bit (an ingress stage register with no reset that can only ever load 0) and the netlist 0, because synthesis chose that power-up value. The tile is not written then, so neither side is wrong, but the proof needs synthesis to keep power-up values or the check to accept them, and a proof unit by unit to finish. ``make equiv_bridge`` was not run, and no routed netlist exists to check.
   * - Hold timing and the fast corner
     - No layout reached extraction, so hold and the fast corner have been timed only with estimated parasitics, in the layout runs of the requester build.
   * - ``.ci/run`` time
     - The aim is about half an hour. The last ``.ci/run`` took 67 minutes on 8 cores, but a second ``.ci/run``, a layout and two netlist simulations shared the machine, so its time alone is not known. ``idle_target`` now runs its eight simulations side by side in make's job pool, and its longest target is ``perf_bridge`` (27 minutes in that run).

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
     - The shared flop bank (``atl_gated_bank``) has its group enables proved with the latch model of the gate at four groups. The unit gate-enable proofs still model ``atl_clock_gate`` as a wire at sizes where each gated unit has a single group, so a wrong group decode in a bank that keeps its own gate (table state, destination health, completer slot flags and lists, drain trackers, reorder-buffer codes, flags and lists, timeout walk flags) would not be found. How the completer timer drives its issue-epoch bank is checked in simulation only.
   * - Coverage scope
     - ``make coverage`` leaves out ``perf``, ``perf_bridge``, ``timeout_window`` and ``idle_target``, which run only in ``make test``.
   * - Macro timing at the fast corner
     - The macros have one Liberty file each, so both layout corners use the same macro timing.
   * - Far-node reference after a reset
     - After a reset, or after a failed or timed-out inbound write, the far-node reference treats the written lines as unknown for the rest of the test, so later reads and the final memory check skip those lines.
   * - Duplicate responses held very long
     - A copy of a response that arrives after its tag was allocated 16 more times matches the new request. The interface specification forbids such a copy, and nothing in the block can detect it.
   * - Idle target scope
     - ``make idle_target`` measures both builds with seeds 1 and 2. Besides the timebase and epoch counters it excludes seven named nets that hold no state: the R and B ready inputs of the reorder buffer and of its two output slices, which follow the testbench, and the timer's combinational entry age.
   * - Link credit floor
     - A write starts only when VC 0 holds one credit more than its beats, so the link layer must advertise at least 6 VC 0 credits.
