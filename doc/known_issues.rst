Known issues
============

This list holds every test that fails today, every target that is missed, every feature or sign-off step that is not done, and the weaknesses found by reviews, probes and reasoning. ``make test`` reports a test listed under Failing tests as a known failure instead of counting it as failed, so the list must be kept exact.

Failing tests
-------------

A failing test is listed by its build and its name, as the summary of ``make test`` prints them after the make target. The line ``FAIL test_unit_reg_slice unit_reg_slice_skid_gated: test_atl_reg_slice.test_reset_mid_traffic``, for example, is listed with the build ``unit_reg_slice_skid_gated`` and the test ``test_atl_reg_slice.test_reset_mid_traffic``. The build is mostly the run name that the target's make fragment gives, and the summary prints it for every result. A row matches only that build's result of that test, so the same test failing in another build of the register slice still fails the run. A target that fails without a failing test, for example because its model does not build, is listed by its make target with the test left empty. A row that cannot be read fails the run.

No test fails. A failing test is listed in a table of three columns (build, test and reason) here.


Missed targets and steps not run
--------------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - State and reason
   * - Timing of the units alone in synthesis
     - Timed alone under the budgets of ``syn/unit_budgets.sdc``, the bridge build's completer misses by 5.2 ps before layout repair (``make synth``). Its layout meets the clock.
   * - Reduced-size layouts
     - Not run on this RTL, because every unit passes its layout at full size.
   * - Routed netlist checks on this RTL
     - The bridge build's routed reorder buffer was proved equal to the RTL before the local signals of the reorder buffer's list were renamed to whole words, and not to this RTL. ``make gls_routed_<build>`` was run on the layouts of that RTL too. ``make synth`` gives the same unit netlists for both, and the requester build's routed reorder buffer was proved equal to this RTL.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Description
   * - Ideal-clock slack between runs
     - The worst slack by ideal clocks in ``make synth`` moves with any change of the RTL, by up to a few hundred picoseconds, because every unit is built with the timing of its whole build and the sizing that synthesis leaves on large nets before repair changes with it. Two runs on the same RTL give the same netlist. A change in one unit therefore changes the netlist of every unit, and every unit must be laid out again.
   * - Allocation held for a queued log record
     - When a tag whose error log record waits for its context goes back into the free list, the table offers no tag until that record has read its context. The wait is at most LOG_WAIT_LIMIT + 2 cycles per record, and while records wait under a steady stream of response headers the matcher takes 16 beats in 17 cycles.
   * - Free-tag count after a drain
     - TAG_COUNT's free count lags the release of a large drain by a few hundred cycles while the release queue pushes tags into the free list.
   * - Formal proofs of the reorder buffer and the completer
     - ``rob_safety``, ``rob_progress`` and ``rob_returns`` are bounded at 11, 14 and 17 cycles and ``completer_drain`` at 10. ``rob_returns``, with 2 link tags and without the order properties, proves that every read slot comes back exactly two cycles after its R beat and every local token in the cycle after its response, never when it is not owed and never above capacity, and its covers (``rob_reach``) reach a link R beat, a slot return and its reuse, and a local token's return and reuse. The credit checks rely on the order, which ``rob_safety`` proves to 11 cycles only, where no link R beat is taken. The proofs are bounded because an unbounded proof needs invariants over the lists, the walk and the output queues, and those are not written. The harness uses IDs 1 and 2 only. That every reserved beat is eventually taken (so every slot is freed), that every completer slot is eventually freed, and that one ID cannot starve another in the reorder buffer are not proved.
   * - Formal clock-gate checks
     - The gate proofs check, with the latch model of the gate, the write conditions that each harness names for its banks. A write path added to a bank must also be added to its harness, or a write with the gate shut would go unseen, and the proofs do not check that the right entry is written. The reorder buffer's R output queue and R output register are in no unit gate proof. The gated bank proof covers the queue's bank, and the register slice's unit test covers the register at its ports.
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
   * - Matcher ready at the edge where its reset copy rises
     - A fault that drops the reset term from the matcher's ``rx.ready`` shows only in the one cycle where the matcher's reset copy rises. The bound checker catches it on the default simulator, but not in the Verilator runs of ``make coverage``, and the table's unit testbench releases its reset at a falling edge, so it never reaches that cycle.
   * - Table formal checker in the idle runs
     - The idle-toggle runs bind only the checkers named after a unit of the build, so ``atl_ort_formal_chk`` is not bound there.
   * - Clock gates of the register slice
     - The slice's unit test checks its ports only. That the ``GATE_CLOCK`` setting really puts its data registers behind a gate is checked by no test or proof, because the reorder buffer's gate proof leaves its R output register out.
   * - Known failures of a whole target
     - A listed row with an empty test covers every build of its make target. A target whose failures are all listed is not counted again when another of its builds ends without results, because the summary cannot tell which build failed the target.
   * - Read data slots and outstanding requests
     - Every read reserves one of 512 read data slots for each beat, so 512 requests can be outstanding only when they are 64 B reads. With 256 B reads the block holds 128, and every later request waits behind the one that finds too few slots (see the interface specification, Requests at AXI).
   * - Completer fault seen only in its unit test
     - Mutant m26 in the completer is caught by the completer's unit tests alone. No top-level test fails on it.
   * - Waived mutant m15
     - m15 survives its unit test and is waived. It changes only the reset value of ``clear_valid_q`` in the health manager, and the clear it causes in the first cycle after reset finds every destination already reset, with no strikes to clear and none to block. No equivalence proof was run, because eqy compares the next-state logic of matched registers, and a reset value differs there.
   * - Register slice with skid entry and clock gate
     - With both SKID and GATE_CLOCK set, the slice's port register and skid entry share one clock gate. No instance and no unit test build uses that setting, so it is not tested.
   * - Port clock latency across corners
     - The layout's virtual port clock takes one latency from the soonest arrival of the unit's clock tree at the fast corner to the latest at the slow one, because the stock flow times both corners in one mode, and the timer applies separate min and max latencies by early and late arrival alone. Every output fed from flops therefore needs hold padding at the fast corner, and every input registered at its pin needs up to the unit's own tree delay at the slow corner less the soonest arrival. The side of the crossing with the flops must leave room for that padding (Layout, Port clock latency).
   * - Reorder buffer busy term
     - ``pwr.rob_busy`` leaves out the two-cycle delay line of returned read slots and the local token return flops. A return in flight therefore does not hold off ``lp_req``. It reaches the ingress within two cycles, far below any IDLE_CYCLES that lets a request finish, and nothing is allocated while ``lp_req`` is high anyway.
   * - Assertions that start in reset
     - The default simulator does not disable an assertion attempt that started in a cycle in which its disable condition was true, once that condition is false again, and Verilator does. Every property and cover point over more than one cycle therefore repeats its reset terms, sampled, in its antecedent, and ``test_reset_short`` places resets of one to three cycles against every kind of event. A new property that leaves the terms out is caught only where one of those resets falls in its start cycle, and only on the default simulator.
   * - Health lookups of an unknown destination
     - A request to a map entry that was never written carries an unknown destination into the lookups in four-state simulation. The ingress masks it, because such a request fails DECODE, and the health checker skips the cycles in which the presented destination is unknown.
   * - Turns of reads and writes
     - The interface specification leaves the order between a read and a write free and says only that the two queues take turns. No top-level test checks the turns, because the ports do not show when a staged write is ready. The storm test checks each channel's own order and prints how many groups of requests fit no single order across both.
   * - Scope of the storms
     - A storm has no reset, no low power, no change of the address map or of a class, and no failure by strikes, because its held responses are too few per destination to reach FAIL_THRESHOLD. Those are tested by their own directed tests. Only SEED 1 runs in ``make test``.
   * - Reference model and the allocation cycle
     - The reference model judges a request against its destination's state when the request arrives, not in its allocation cycle. The tests that place a state change within a few cycles of a request (``test_fail_sweep``, ``test_power_returns``, ``test_storm``) work out the allocation cycle from the cycle counts of the interface specification themselves.
   * - Late slot return in the reorder buffer's unit test
     - A slot returned one cycle late (a release delay of 3 on a copy of the RTL) passes the model checks of all 40 unit tests of the reorder buffer. It is caught by the checker property ``a_rsv``, which fails the unit run, by ``rob_returns`` and by ``test_credits``.
   * - Order of local tokens under a timing fault
     - ``test_local_token_goes_to_the_oldest`` checks which waiting request takes a returned token, not when. A token returned a cycle early or late passes it, and is caught by the exact waits of ``test_local_tokens_at_the_edge`` and by ``atl_credit_chk``.
   * - Latencies without a number in the specification
     - The interface specification gives no cycle count for some waits, so the tests allow a margin there: from the RX port to the matcher and from an abort to AXI near a timeout (the reference model accepts either outcome there), the allocation of a request behind a backlog when its destination fails (``DEST_FAILED`` is accepted for requests taken up to 32 cycles before FORCE_FAIL in the fault tests) and the length of a release walk (3,000 cycles in ``test_health``). Nor does it give the rise of ``lp_req`` when no port event has come since the link layer left low power on its own, so ``test_power`` then checks only that the rise comes no sooner than IDLE_CYCLES + 1 cycles after the last busy cycle. What a write of IDLE_CYCLES does to a count under way is not given either, and a rise counted from an event before such a write is not judged.
   * - Framing of received messages
     - The block relies on the link layer to deliver every message it starts whole and to take the credits of all its beats when it starts it (interface specification, Credits and tl_ready). A data-lane message whose eop never comes holds its receive queue, so on VC 0 every message behind it waits until reset, and a response without eop swallows the response behind it into one broken message. The testbench's link model keeps both rules, and no test breaks them.
   * - Inbound drops in the bridge build
     - The completer drops an inbound request of an unknown type, or one whose beats do not fit, without a counter, and in the requester build a VC 0 beat without sop after a whole message is not counted in CNT_INBOUND_DROPPED.
   * - Class table entries above 255
     - With the class table selected, a write to an index of 256 or more is ignored and a read returns the entry at the index modulo 256. The register map does not say what these indices do, and no test uses them.
   * - Power monitor and a reset in the bridge environment
     - The bridge environment clears the power monitor's state before the reset edge, so a reset while ``lp_req`` and ``lp_ack`` are both high would be reported as a handshake fault. No test resets there.
   * - Low-power margins in the return test
     - ``test_power_returns`` allows 40 cycles for the rise of ``lp_req`` and 16 for its fall after the link leaves low power, although the interface specification gives exact counts for both. ``test_power`` checks those counts.
   * - Drain answers of several beats
     - That a drain answer of more than one beat is dropped as malformed and releases nothing is checked by the link's unit test of broken framing only on the beat count the link passes on. No test sends such an answer at the top level.
   * - Verible formatting of the RTL
     - 30 of the 76 RTL files differ from the output of ``verible-verilog-format`` with its default options, in 423 lines of alignment and line breaks, mostly in the checkers and interfaces. No make target runs the formatter, so nothing keeps the files formatted.
   * - Mutant runs that fail by an assertion alone
     - The mutant runner judges a run by the failed test cases in its results. A run in which only a bound checker's assertion fails, and every test passes, is reported as not built, and one in which an assertion fails every cycle can slow the simulator past the time limit and is reported as timed out. No row of either table ends so in ``make mutants`` on this RTL, but a row judged so would leave the table instead of counting as killed.
