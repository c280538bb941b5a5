Code coverage
=============

We measure line and branch coverage of the RTL of both builds with Verilator, over the unit and top-level tests of ``make test``, and we collect the cover points of the verification plan. ``make coverage`` is part of the CI command. It fails below 90% of the lines or of the branches, on a cover point that was never hit or is in no build, on a test target that failed or left no data, and on a data file that it cannot read.

How a run works
---------------

Every test target is built again with ``--coverage-line --coverage-user`` and run with ``ATL_COVERAGE=1`` in ``build/coverage/tests``, so the plain test builds are left alone. There is one model per top (requester and bridge), which every top-level target of that build shares, and one per unit bench. The link bench builds two parameter variants and the table bench three.

The run has two phases, each with ``COVERAGE_JOBS`` jobs at once, the number of cores by default. Under a parallel make, as in CI, they take their jobs from its pool instead.

#. The two top-level models compile while the unit benches build and run. The C++ compiles take their jobs from the same pool, except in the link and table benches, which build through their own scripts.
#. Every top-level test target runs on the model of its build, all in parallel.

A top-level test is not started before its model exists, because it would hold a job while it waited for the build.

Each simulation is started through ``dv/coverage/merge_coverage.py run``, which gives it a data file of its own under ``build/coverage/data/<target>/``. The test output of each target goes to ``build/coverage/data/<target>.log``. The top-level coverage builds also contain the plan's cover modules from ``dv/coverage/atl_covers.f``. Four targets of ``make test`` are left out, besides the model's pytest suite. ``perf``, ``perf_bridge`` and ``timeout_window`` repeat the traffic of the functional tests for tens of thousands of cycles and would be the longest runs by far, and ``idle_target`` has a toggle build of its own.

What is counted
---------------

A coverage point is counted once per source position, so instances and parameter variants of one module share it, and so do the two builds. Only the design itself counts: ``rtl/`` without the checkers, the package and the interfaces. Testbench code is never counted.

.. list-table::
   :header-rows: 1

   * - Measure
     - Counted as
   * - Line
     - A source line is hit when any line or branch point whose span contains it was hit.
   * - Branch
     - Every arm that Verilator marks as a branch (``if``, ``else``, each ``case`` item and both arms of ``?:``) must be taken at least once.
   * - Cover point
     - Every ``cover property`` in a coverage build must be hit in at least one test, and every cover point listed in the verification plan (section Cover points) must be in some build. The counts are read from the data files.

Results
-------

The figures below come from the run of ``make coverage`` inside ``.ci/run``, over the unit benches and the top-level targets of both builds, with the exclusions applied. The register slice, the gated flop bank and the read stage are counted under common, where their own unit benches and every unit that uses them reach them. All 53 cover points were hit, the fewest being ``c_drain_start_in_alloc_cycle`` and ``c_response_meets_timeout`` (3 hits each).

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - common
     - 155 of 158 (98.1%)
     - 85 of 86 (98.8%)
   * - completer
     - 310 of 312 (99.4%)
     - 98 of 100 (98.0%)
   * - health
     - 217 of 217 (100%)
     - 81 of 82 (98.8%)
   * - ingress
     - 334 of 334 (100%)
     - 144 of 144 (100%)
   * - link
     - 233 of 233 (100%)
     - 152 of 154 (98.7%)
   * - ort
     - 169 of 169 (100%)
     - 80 of 80 (100%)
   * - regs
     - 332 of 332 (100%)
     - 81 of 82 (98.8%)
   * - rob
     - 396 of 396 (100%)
     - 178 of 180 (98.9%)
   * - rsp_match
     - 98 of 98 (100%)
     - 33 of 34 (97.1%)
   * - timeout
     - 178 of 178 (100%)
     - 82 of 84 (97.6%)
   * - Total
     - 2,422 of 2,427 (99.8%)
     - 1,014 of 1,026 (98.8%)


Exclusions
----------

An exclusion removes the lines and branches of a line range, of a function, or of every line that matches a pattern, in one file. They are listed in ``dv/coverage/exclusions.tsv`` with their reasons, and an exclusion that no longer matches anything fails the run, so a stale one cannot hide new code.

.. list-table::
   :header-rows: 1

   * - File
     - Where
     - Reason
   * - ``rtl/common/atl_ram_1r1w.sv``, ``rtl/common/atl_ram_1p.sv``
     - function ``best_kind``
     - It picks the RAM macro from the parameters and runs only during elaboration, so no simulation can count its lines.
   * - ``rtl/timeout/atl_timeout.sv``
     - ``default`` of the walk phase case
     - The walk phase is two bits wide and all four codes have their own case items.
   * - ``rtl/health/atl_health.sv``
     - ``default`` of the drain phase case
     - The drain phase is reset to ``DRAIN_FREE`` and only loaded with named phases, so its eighth code cannot occur.

We never exclude code only because no test reaches it. Such code stays in the figures and is listed below.

Code not reached
----------------

These are the lines and branches that no test reached, with the stimulus that would reach each one.

.. list-table::
   :header-rows: 1

   * - Code
     - Stimulus that reaches it
   * - ``atl_read_stage`` (the read stage of ``atl_fifo_ram`` and ``atl_link_rxq``), refill of the second output stage
     - Fill the FIFO, hold ready low until both output stages hold data, then pop one entry in the cycle a RAM read returns.
   * - ``atl_link_tx``, the response arm of the data lane's VC in the requester build
     - None. The requester build sends only requests on the data lane, so the arm cannot be reached there, and the bridge build has its own copy of the line.
   * - ``atl_health``, a drain slot held in ``DRAIN_WALK_REQ``
     - None. The single drain answer port lets at most one slot enter ``DRAIN_WALK_REQ`` in a cycle, and the release request takes that slot in the next one, so the hold arm cannot be reached.
   * - ``atl_completer_slots``, the single-group arm
     - Only built with one slot group, which no test build uses.
   * - ``atl_rob``, the index of a single local token
     - Only built with one local token (8 tags), which no coverage build uses.
   * - ``atl_rsp_match``, a drain answer with more than one beat
     - A drain answer message that carries data beats, which the matcher takes as another message.
   * - ``atl_link_pwr``, quiet counter saturated
     - More than 65,535 quiet cycles in the run state without entering low power.
   * - ``atl_regs``, counter saturation
     - A counter driven past 2^32 - 1, or preset near it.
   * - ``atl_timeout_timebase``, an epoch of 0 ticks
     - A class programmed with 0 epoch ticks.
   * - Hold arms of gated registers: ``prio_any_q`` in ``atl_rob_list``, ``bank_flags`` in ``atl_timeout``, ``waits_q`` in ``atl_completer_drain``
     - A cycle in which the gated clock runs but the register's own enable is low. If the clock gate enable equals the register enable, the arm cannot be reached and the enable term can be dropped from the RTL.

Running
-------

``make coverage`` prints one line per model and test target with its time, then one table row per unit, one line per cover point and a last line such as ``coverage: lines 95.2% branches 93.8% cover points 33 of 33``. The report is kept in ``build/coverage/report.txt``. To see which lines and branches were missed, run ``verilator_coverage --annotate build/coverage/annotated build/coverage/data/*/*.dat`` from the top of the repository.
