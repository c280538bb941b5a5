Code coverage
=============

We measure line and branch coverage of the RTL with Verilator, over the same unit and top-level tests that ``make test`` runs, and check that every cover property in the bound checkers was hit at least once. ``make coverage`` runs it all and fails below 90% of the lines or of the branches, on a cover point that was never hit, and on a test that did not run or left no data.

What is measured
----------------

Every test target is built again with ``--coverage-line --coverage-user`` and run with ``ATL_COVERAGE=1`` in its own folder (``build/coverage/tests``), so the plain test builds are left alone. Each simulation writes its own data file, and ``dv/coverage/merge_coverage.py`` merges them all.

A coverage point is counted once per source position, so instances and parameter variants of one module share it. Only the design itself counts: ``rtl/`` without the checkers, the package and the interfaces. Testbench code is never counted.

.. list-table::
   :header-rows: 1

   * - Measure
     - Counted as
   * - Line
     - A source line is hit when any line or branch point whose span contains it was hit.
   * - Branch
     - Every arm that Verilator marks as a branch (``if``, ``else``, each ``case`` item and both arms of ``?:``) must be taken at least once.
   * - Cover point
     - Every ``cover property`` in ``rtl/checkers/`` must be hit in at least one test. A checker whose unit is in no test build counts as missed.

Results
-------

The figures below come from one run of ``make coverage`` over every unit and top-level test of ``make test``, with the exclusions applied. The run took 37 minutes on a loaded 8-core machine, most of it compiling the coverage builds, which is why it is not part of CI.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - common
     - 106 of 109 (97.2%)
     - 60 of 62 (96.8%)
   * - completer
     - 265 of 269 (98.5%)
     - 99 of 102 (97.1%)
   * - health
     - 196 of 196 (100%)
     - 73 of 76 (96.1%)
   * - ingress
     - 276 of 276 (100%)
     - 114 of 114 (100%)
   * - link
     - 164 of 167 (98.2%)
     - 116 of 118 (98.3%)
   * - ort
     - 122 of 123 (99.2%)
     - 70 of 72 (97.2%)
   * - regs
     - 306 of 306 (100%)
     - 67 of 70 (95.7%)
   * - rob
     - 369 of 369 (100%)
     - 163 of 164 (99.4%)
   * - rsp_match
     - 98 of 98 (100%)
     - 32 of 32 (100%)
   * - timeout
     - 153 of 153 (100%)
     - 68 of 70 (97.1%)
   * - Total
     - 99.5%
     - 98.0%

All nine cover properties were hit, the fewest being ``c_head_abort`` in the ingress checker (31 hits) and ``c_walk_done`` in the timeout checker (43).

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

These are the arms that no unit test reached, with the stimulus that would reach each one.

.. list-table::
   :header-rows: 1

   * - Code
     - Stimulus that reaches it
   * - ``atl_fifo_ram`` and ``atl_link_rxq``, refill of the second output stage
     - Fill the FIFO, hold ready low until both output stages hold data, then pop one entry in the cycle a RAM read returns.
   * - ``atl_health``, ``default`` of the command decode
     - A health command with the unused kind code 3.
   * - ``atl_health``, ``drain_limit`` when ``drain_timeout_ticks`` is 0
     - Start a drain with the drain timeout set to 0.
   * - ``atl_health``, a drain slot waiting in ``DRAIN_WALK_REQ`` or ``DRAIN_RELEASED`` while another slot is served
     - Two drains whose answers arrive in the same cycle.
   * - ``atl_completer``, ``in_ready`` for an unexpected message type
     - An inbound message on VC 0 whose type is neither a request nor a drain marker.
   * - ``atl_completer``, chunk release by a late last R beat
     - A local read that times out at the completer and whose last R beat arrives afterwards.
   * - ``atl_completer_slots``, the single-group arm
     - Only built with one slot group, which no test build uses.
   * - ``atl_link_pwr``, quiet counter saturated
     - More than 65,535 quiet cycles in the run state without entering low power.
   * - ``atl_ort``, abort code of a PENDING entry and of a timeout abort
     - In the unit test, a destination walk over a PENDING entry and a timeout abort. The top-level tests reach both.
   * - ``atl_timeout_timebase``, an epoch of 0 ticks
     - A class programmed with 0 epoch ticks.
   * - Hold arms of gated registers: ``prio_any_q`` in ``atl_rob_list``, ``bank_flags`` in ``atl_timeout``, ``waits_q`` in ``atl_completer_drain``
     - A cycle in which the gated clock runs but the register's own enable is low. If the clock gate enable equals the register enable, the arm cannot be reached and the enable term can be dropped from the RTL.

Running
-------

``make coverage`` prints one table per unit, one line per cover point and a last line such as ``coverage: lines 95.2% branches 93.8%``. The report is kept in ``build/coverage/report.txt``. ``make coverage_missed`` lists every line and branch that no test reached, with its source text, from the data of the last run.
