Verification
============

We check the requester build at its ports against a Python reference model of the tag lifecycle. The model and the tests were written from the interface specification and the register map only, never from the RTL. The testbench runs in cocotb with assertions enabled, on the simulator named in ``tools/`` or on Verilator, so the bound checkers fire during every test.

Testbench
---------

The testbench drives ``atl_requester_top`` from three sides and checks everything the block does against the model.

.. list-table::
   :header-rows: 1

   * - Piece
     - File
     - Job
   * - Reference model
     - ``dv/model/atl_model.py``
     - Request checks and decode, tags with generations and quarantine, sessions, timeouts, destination health as seen by a requester, per-ID order, error codes and the response verdicts with their counters
   * - Header and codes
     - ``dv/model/atl_defs.py``
     - Header bit positions, message types, error codes and the beat and credit cost of each message
   * - AXI agent
     - ``dv/tb/atl_env.py``
     - cocotbext-axi channel drivers on ``s_axi_*`` with random RREADY and BREADY, and a handshake monitor that feeds the model
   * - APB
     - ``dv/tb/atl_env.py``
     - cocotbext-apb host on ``apb_*``, with register offsets read from ``sw/atl_regs.h``
   * - Link layer
     - ``dv/tb/atl_link_model.py``
     - Both lanes in both directions, credits per VC in beats, tl_ready and credit initialization, latency, starvation and the low-power handshake
   * - Remote nodes
     - ``dv/tb/atl_remote_node.py``
     - Memory per destination, latency per destination, in order per destination and out of order across them, silent and held destinations, and stale, duplicate and malformed responses on demand

We use the channel drivers of cocotbext-axi rather than its ``AxiMaster``, because the master matches responses to requests by ID itself, which would hide an ordering fault, and because it cannot issue the illegal bursts that the local completion test needs.

Inputs are driven just after the rising edge and every port is sampled at the falling edge. A handshake seen at the falling edge is the one that happens on the next rising edge. The clock starts low, so its first rising edge already samples ``rst_n`` low and every output flop has a known value from then on.

The bound checkers count on the registered reset too. A unit's reset copy has no value before the first reset reaches it, so the checkers of the table, the matcher, the timeout engine and the health manager stay disabled until they have seen their unit's reset low once. The checkers of the units that drive port flops (ingress, reorder buffer, link interface, registers and completer) are disabled instead while ``port_en`` is low, because ``port_en`` drops a valid without a handshake and the unit reset follows. Their own properties check that every port output is low in the cycle after ``port_en`` was low (for example ``a_no_valid_port_off`` in the reorder buffer).

A disable condition is not sampled, and the two simulators apply it differently at the end of a reset. A unit's reset copy is a flop, so at the last edge that samples it low its current value is already high. The default simulator starts an attempt at that edge and does not disable it, while Verilator uses the sampled value and does. An attempt started there would judge values sampled in reset, or just before it after a one-cycle reset, against the state after the reset. Every property and cover point that spans more than one cycle (``|=>`` or ``##``) therefore repeats its reset term, sampled, in its antecedent, as in ``rst_n && cmd_valid |=> cmd_done``. Where a checker is disabled by both ``rst_n`` and ``port_en``, either term will do, because the two rise at the same edge. A ``$past``, ``$stable``, ``$rose`` or ``$fell`` evaluated in the first cycle after a reset reaches into the last reset cycle on both simulators, so such a property either takes ``$past(rst_n)`` as well or starts from a flop that the reset clears (``s4_loaded_q`` in the ingress checker, for example). Properties that check the reset itself, such as ``a_no_valid_port_off``, have no disable condition and are not affected. The completer checker clears its models while ``port_en`` is low, two cycles ahead of the unit, so its single-cycle checks take the sampled ``rst_n`` and ``port_en`` too.

Scoreboard
----------

These checks run in every test, and any one of them fails the test:

* Every accepted request completes exactly once. A completion pops the oldest open request of its ID and channel, so a response out of ID order, a second completion or a missing one is caught.
* RRESP, BRESP, RUSER and BUSER match the code that the model predicts, and a read returns exactly AxLEN+1 beats with one code on all of them.
* Read data equals what the remote node returned for that request's own tag and generation, and the remote node read it from its memory when the request arrived. Stale, duplicate and malformed responses carry fresh random data, so a response delivered against the wrong generation shows up as a data mismatch.
* Every link request carries a tag that is free in the model, the next generation of that tag, the current session, the ``src_node`` strap, the class of its AXI ID and the AXI protection bits. Write data and byte enables match the W beats.
* No message starts without credit for all its beats, messages do not interleave on the data lane, the header lane carries only read requests and drain markers, and nothing is sent while ``tl_ready`` is low or during the low-power handshake.
* The block never returns more RX credit than its receive depth (32 beats on VC 0, 64 on VC 1).
* While ``rst_n`` is low, no ready is high and no credit is returned.
* At the end the response and local completion counters agree with the model, and ``TAG_COUNT`` shows every tag free apart from those the model still holds in quarantine.

Where a race decides the outcome, for example a response that reaches the block close to its timeout, the model keeps the set of permitted outcomes and settles it when the completion arrives. Its counters then hold a range.

The model itself has unit tests (``dv/model/test_*.py``, run by pytest). They cover the header layout against ``atl_pkg``, the request checks, decode, the tag lifecycle, stale and duplicate judging, quarantine and late release, and the link and remote-node models.

Tests
-----

Random tests run on fixed seeds (``SEED``, default 1).

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_random_traffic``
     - 1,500 reads and writes of 1 to 4 beats on 24 IDs and 16 destinations with random latency per destination and 30% R and B backpressure
     - ordering, exactly-once completion, read data, generations
   * - ``test_same_id_streams``
     - 800 requests on two IDs spread over destinations with latencies from 5 to 400 cycles, 50% backpressure
     - per-ID order across destinations
   * - ``test_local_completions``
     - register and counter reset values, then wrong size, FIXED and WRAP bursts, unaligned, 4 KB crossing, AxLEN 4 and 63 (with all W beats), outside the aperture, invalid map entry and exclusive accesses, each between two normal requests on one ID
     - request checks, review case 2, local tokens keep ID order
   * - ``test_bad_responses``
     - stale (old generation or session), duplicate and malformed (wrong source, length or type) responses at 20% each, responses to unused tags, and an inbound request
     - matcher verdicts and their counters
   * - ``test_remote_errors``
     - remote SLVERR, DECERR and completer timeout statuses
     - error codes 10 to 12 and their responses
   * - ``test_credit_starvation``
     - TX credits withheld for over 1,000 cycles with requests queued, then returned, then a run with 4 credits per VC
     - credit accounting, no send without credit
   * - ``test_write_data_withheld``
     - 300 64 B reads behind a 256 B write whose W data is held back, then the write's data
     - review R1 (reads at one beat per cycle, at least 95%)
   * - ``test_reset_mid_traffic``
     - reset with responses in flight, an AXI read and an APB read of ``ID`` in the first cycle after reset (the read completes with DECODE, because reset clears the map's VALID bits), register reset values, then the map again, reads to the same destinations that wait for the new session, and more traffic
     - review R11, reset in mid-traffic, access in the first cycle
   * - ``test_reset_with_credits``
     - reset with credits outstanding in both directions, then 2,000 reads
     - review R12, no RX overflow, at least 90% rate after reset
   * - ``test_timeout_silent_destination``
     - reads and writes to a silent destination in all four classes (E from 105 to 420 cycles), then their late responses
     - completion between T and 1.25T, WRITE_UNKNOWN for writes, late release of quarantine
   * - ``test_response_near_timeout``
     - 64 requests whose responses arrive from 60 cycles before T to 1.25T after the request is sent
     - review R2 and R4 (response and abort meet on one tag, exactly-once completion, late release)
   * - ``test_dest_fail_and_drain``
     - forced failure of a silent destination with requests outstanding and more held behind VC 0 credit, new requests to it, then a drain whose answer releases the quarantined tags
     - review R3 and case 1 (NOT_SENT for pending requests), DEST_ABORT codes, DEST_FAILED fast fail, abort within 1,500 cycles, drain release
   * - ``test_tags_quarantined``
     - 512 reads to silent destinations time out, then new requests, then the late responses
     - TAGS_QUARANTINED, release of all 512 tags
   * - ``test_perf_many_ids``, ``test_perf_one_id``
     - 64 B reads with a 400-cycle round trip and R always ready, measured over 20,000 cycles after a warm-up
     - throughput target and review R7

The random-initial-state run builds the block with ``--x-assign unique --x-initial unique`` and runs ``test_random_traffic`` with ``+verilator+rand+reset+2``.

The timeout window is measured from the AXI handshake of a read, or the later of AW and WLAST of a write, to the handshake of its response. The specification measures from allocation, which comes a few cycles after the handshake, so the upper bound is checked with 8 cycles of margin.

Timeouts, quarantine, health and drains
---------------------------------------

A second set of top-level tests covers what happens when responses do not come back. It uses the same model, agents and scoreboard, with a few additions in ``dv/tb/atl_fault_env.py``. The remote node can hold chosen responses and answer drain markers after a set delay or never, and it logs every request in VC 0 order. The model also accepts the outcomes that only a race at the ports can decide, such as a request to a destination that has just answered its drain marker, which either completes with DEST_FAILED or goes out once the release walk is done. A quarantine watch fails the test if any request leaves on a tag that is still quarantined.

The timeout window is measured from the AR handshake of a read and from the AW handshake of a write for the upper bound, and from the later of AW and WLAST for the lower bound, with no margin. Each figure is the completion cycle minus the issue cycle, divided by T.

To hit a response and a timeout in the same cycle we do not need to see inside the block. Each run starts from reset and issues one request at the same cycle, so its abort always falls on the same cycle, and only the arrival of its held response moves. A bisection finds the first arrival cycle at which the abort wins, and the four cycles on each side of it are run too. At the smallest T the response wins up to 3,397 cycles after issue and the abort from 3,398 on, for 64 B reads, 256 B reads and writes alike (the ``race`` lines of ``make test_timeout`` and ``make test_review``).

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_timeout_window`` (make ``timeout_window``)
     - 32 reads and writes of 1 to 4 beats to silent destinations per setting, at TIMEBASE_DIV 1 (classes at EPOCH_TICKS 105, 120, 140 and 160), 2, 4 and 8 (EPOCH_TICKS 105), next to full-rate reads and writes elsewhere and a failure walk of 64 256 B reads that lands on the first timeouts. Prints ``timeout_window T=<cycles>: min <x>T max <y>T``
     - window target, R5, R6, R14
   * - ``test_fail_target`` (make ``fail_target``)
     - 512 64 B reads and writes outstanding to one silent destination, then FORCE_FAIL, then a drain. Prints ``fail_target: <cycles>``
     - failure target, one log record per failure, drain of 512 quarantined tags
   * - ``test_response_meets_timeout``
     - bisection of a 64 B read's response arrival around its abort
     - response and timeout in the same cycle
   * - ``test_late_response_after_generation_wrap``
     - a quarantined tag whose late response arrives after every other tag was used 17 times, with a stale copy before it
     - late response after the generation wrap, no reuse while quarantined
   * - ``test_fail_while_waiting_for_credit``
     - FORCE_FAIL with requests at the head of the request queue and VC 0 credit returning from 4 cycles before to 8 cycles after the command
     - failure while waiting for credit, the cycle credit arrives
   * - ``test_write_timeout_unknown``
     - a write and a read to a silent destination, log records, counters, strikes and interrupts
     - WRITE_UNKNOWN against READ_TIMEOUT, error log fields
   * - ``test_tags_quarantined_irq``
     - all 512 tags quarantined, then TAGS_QUARANTINED with its interrupt, then a request that waits for the one live tag
     - TAGS_QUARANTINED and the wait rule
   * - ``test_error_log_overflow``
     - ten timeouts against an eight-record log, then ``CNT_CLEAR``
     - log order, overflow count
   * - ``test_strikes_suspect_then_failed``
     - timeouts to one destination up to FAIL_THRESHOLD (read from ``HEALTH_THRESH``) while another streams at full rate
     - SUSPECT and FAILED by strikes, R8
   * - ``test_claim_clears_strikes``
     - a claimed response between timeouts
     - strike clear
   * - ``test_drain_after_walk``
     - refused commands, the marker behind requests queued on VC 0 credit, release of 24 quarantined tags, HEALTHY, counters and interrupt
     - drain
   * - ``test_drain_timeout``
     - an unanswered marker with DRAIN_TIMEOUT 600, then an answered drain
     - drain timeout
   * - ``test_drain_with_late_responses``
     - 48 late responses spread across the drain marker and its answer
     - drain while late responses arrive
   * - ``test_r2_late_response_after_abort``, ``test_r4_same_cycle_exactly_once``
     - the same bisection for a 128 B write and a 256 B read, checking the counters, the log and TAG_COUNT after each run
     - R2, R4
   * - ``test_r3_timeout_while_waiting_for_credit``
     - writes that time out while VC 0 has no credit, with credit returning among their aborts
     - R3
   * - ``test_r5_window_with_full_rate_traffic``, ``test_r6_window_with_walk_and_long_reads``
     - one pass of the window test at the smallest T, without and with the walk
     - R5, R6
   * - ``test_r13_timer_write_meets_sweep``
     - 512 tags freed by late responses about 40 epochs after issue and reused at once while the sweep runs
     - R13
   * - ``test_r14_class_per_id``
     - IDs in classes with T from 3,360 to 6,720 cycles on one silent destination
     - R14
   * - ``test_r15_drain_answer_then_new_requests``
     - requests to the destination from the cycle its drain answer arrives until four have gone out, then their timeouts
     - R15
   * - ``test_case1_pending_requests_of_failed_destination`` to ``test_case6_tokens_ahead_of_abort``
     - second-review cases 1, 3, 4, 5 and 6 (case 6 with RREADY high one cycle in four, which the timeout bound does not assume)
     - second review

Two more modules run on the requester build. ``make test_due_fail`` runs the first two tests below and ``make test_drain_power`` the other four.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_due_fail_read``, ``test_due_fail_write``
     - one 64 B read, or one 128 B write, to a silent destination, forced FAILED 600 cycles after issue, after its timeout has completed, and at every offset of a bisection across the cycle in which the force meets the timeout abort, with the four offsets on each side. Every run starts from reset and issues at the same cycle, so only the force moves. Prints ``due_fail <label>: ...`` with the last offset that completes with the destination abort and the first that completes with the timeout
     - exactly one completion, with either the timeout code or the DEST_ABORT code and nothing else, and the counters, strikes, log records and quarantine that go with that code, the late response releasing the tag, and both outcomes seen around the meeting cycle
   * - ``test_drain_low_power_slow_wake``
     - START_DRAIN on a failed, idle destination while ``lp_req`` and ``lp_ack`` are high, with a link that takes twice the drain timeout (DRAIN_TIMEOUT 600 ticks) to drop ``lp_ack``
     - ``lp_req`` is low from the second cycle after the PREADY of START_DRAIN, the marker goes out after the wake-up, its answer ends the drain (HEALTHY, ``CNT_DRAIN_DONE`` 1, no timeout, no log record) and reads to the destination then succeed
   * - ``test_drain_low_power_wake_within_timeout``
     - the same with a wake-up of half the drain timeout
     - the drain is answered and finishes
   * - ``test_drain_ready_before_rise``, ``test_drain_ready_just_before_rise``
     - a lone local read wakes the block at IDLE_CYCLES 16, and START_DRAIN on a failed, idle destination is driven so that its PREADY comes two cycles, or one cycle, before the rise of ``lp_req`` that the read's R handshake leads to (IDLE_CYCLES + 1 cycles after it)
     - with PREADY two cycles before, ``lp_req`` does not rise. With PREADY one cycle before, ``lp_req`` still rises when due and is low from the cycle after the first with ``lp_ack`` high. Either way the drain then ends as above

``make test_timeout``, ``make test_health`` and ``make test_review`` run the three modules, and ``make timeout_window`` and ``make fail_target`` the two targets.

Error log and drain answers
---------------------------

``make test_log`` runs ``dv/tb/test_log.py`` on the requester build. The burst tests send ten requests back to back, one per AXI ID, to two silent destinations, and stream 64 B reads to four other destinations from shortly before the first timeout until the last. Class 0 runs at EPOCH_TICKS 420, so the ten allocations share one epoch unless an epoch boundary falls inside the few cycles they take. They then fall due in one sweep pass and abort one per cycle on each lane while a response beat arrives on VC 1 in most cycles. The test fails if the ten error completions spread over more than one sweep pass (64 cycles plus one per request), because the burst would then no longer test what it claims.

Software does not pop during the burst. The log is read once the stream has stopped, because the table may hold its records while responses arrive. It must then hold 8 records, and LOG_OVERFLOW must read 2. Tag and generation come from the request messages that the link model saw, and destination, AXI ID and address from the AXI request and the address map. The specification does not order aborts that fall due together, so we take the order from the error completions. Each request is alone on its ID and R and B are always ready, so each channel returns its errors in abort order. R and B may return in either order, so the records must be a merge of the oldest reads in R order and the oldest writes in B order. After the last pop the log registers read 0 and LOG_NOT_EMPTY is clear.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_log_burst_reads``
     - ten reads time out within a sweep pass, responses flowing to other destinations
     - no record lost while the log has room, the 8 oldest in order, LOG_OVERFLOW, every record field
   * - ``test_log_burst_mixed``
     - five reads and five writes, so both abort lanes write records in the same cycles
     - the same, with READ_TIMEOUT and WRITE_UNKNOWN records
   * - ``test_log_unsent_burst_with_tag_reuse``
     - held reads in a class with a long epoch take every tag but six and VC 0 credit stops, six reads time out unsent while stale responses arrive every cycle, and a seventh read waits for a tag
     - NOT_SENT records keep their own ID and address although their tags come free while the records are queued, and the waiting read then takes one of them
   * - ``test_log_late_release_with_tag_reuse``
     - the same with the six reads sent to a silent destination, whose late responses arrive among the stale ones once the timeouts have returned on AXI
     - READ_TIMEOUT records keep their own request although a late response frees the tag while the record is queued
   * - ``test_drain_answer_dropped_count``
     - an answer with the marker number of no drain in flight, then the right answer and a copy of it 4 cycles later, then an answer that arrives after its drain timed out (DRAIN_TIMEOUT 600), then ``CNT_CLEAR`` and an answered drain
     - ``CNT_DRAIN_DROPPED`` counts every dropped answer and never a correct one, a dropped answer changes neither the drain nor the quarantine, ``CNT_CLEAR`` clears the count
   * - ``test_drain_answer_wrong_source_or_session``
     - answers from another node and with another session while a drain waits, then the right answer
     - both are dropped and counted, and the drain still finishes on the right one
   * - ``test_drain_answer_meets_timeout``
     - DRAIN_TIMEOUT 600 with IDLE_CYCLES 0, a bisection of the answer's arrival around the timeout and the four cycles on each side, each run from reset with START_DRAIN at the same cycle
     - every run ends either answered (HEALTHY, ``CNT_DRAIN_DONE`` 1) or timed out (FAILED, ``CNT_DRAIN_TIMEOUT`` and ``CNT_DRAIN_DROPPED`` 1), never both or neither, and the outcome switches once
   * - ``test_drain_started_in_low_power``
     - START_DRAIN on a failed destination while ``lp_req`` and ``lp_ack`` are high
     - the waiting marker makes the block leave low power and goes out, and the drain finishes

Bridge build, power, reset and registers
----------------------------------------

A third set of tests runs on ``atl_bridge_top`` as well. ``dv/tb/atl_bridge_env.py`` extends the environment with four far requesters that send requests into the completer and check every answer, including the order of drain answers behind earlier responses, and with local memory on the AXI4 master. Local memory is cocotbext-axi's ``AxiRam`` or a hand-driven model that sets latency, returns SLVERR or DECERR, answers late, or returns B ahead of an earlier read's R data.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_bridge_end_to_end``
     - 800 inbound requests from four sources into local memory beside 600 requester-side requests, memory compared at the end
     - completer, both builds' paths at once
   * - ``test_bridge_write_before_read``
     - local memory returns B ahead of an earlier read's R data on one ID
     - R9
   * - ``test_bridge_local_errors``
     - SLVERR and DECERR from local memory come back as status 1 and 2
     - completer error path
   * - ``test_bridge_local_timeout``, ``test_bridge_local_timeout_short``
     - status 3 inside the local timeout window at LOCAL_EPOCH_TICKS 105 and 16, late local answers dropped and counted
     - completer local timeout
   * - ``test_bridge_drain_marker``
     - a drain marker is answered only after every earlier request of its source, and is not held by other sources
     - drain answer order
   * - ``test_bridge_inbound_full``
     - more inbound requests than completer slots, VC 0 credit held back, every request answered
     - completer back-pressure
   * - ``test_perf_bridge_*`` (make ``perf_bridge``)
     - the throughput target in the bridge build while the completer serves remote 64 B reads at full rate, and without inbound traffic for comparison
     - throughput target, R16
   * - ``test_power_idle_entry``
     - lp_req after random traffic at IDLE_CYCLES 64, 300 and 16. In this and every other ``test_power`` test, each rise of lp_req must come exactly IDLE_CYCLES + 1 cycles after the last busy cycle, and none may come while a request, an inbound request or a quarantined tag is open. The last busy cycle is the last with an AXI request, an RX beat, a TX beat, an RX credit return or the R or B handshake of a local completion, or the second after the R or B handshake of a link request. lp_req must then fall in the cycle after the first AXI request or RX beat since its rise, or in the cycle after the first with lp_ack high if that is later, and in the cycle after the link layer drops lp_ack on its own if that comes first
     - low power
   * - ``test_power_last_events``
     - at IDLE_CYCLES 8 and 24, a lone link read, link write, local read and local write (both DECODE), stale response and inbound read, each alone and each met by an AXI read and by an inbound read placed in the cycle before the rise it leads to and in the rise cycle. Before the rise, lp_req must stay low. In the rise cycle, lp_req rises and falls in the cycle after the first with lp_ack high. Each kind of last event that the interface specification lists in section Low power must set at least one rise, the TX beat only in the bridge build, where the completer answers
     - low power
   * - ``test_power_entry_inbound``, ``test_power_entry_axi``, ``test_power_exit``
     - an RX beat or an AXI request in every cycle of entry and exit, each answered, four-phase order kept, nothing sent while lp_req is high
     - R10
   * - ``test_power_single_requests_small_idle``
     - at IDLE_CYCLES 1 and 2, single reads and writes started 0 to 20 cycles after the last response, with a normal and a slow wake-up. lp_req rises IDLE_CYCLES + 3 cycles after the R or B handshake, stays low when the next request is presented in the cycle before that and falls in the cycle after lp_ack when it is presented in the rise cycle, and a request delayed by the handshake waits no longer than what is left of it
     - low power, A6
   * - ``test_power_link_leaves``, ``test_power_quarantine_holds``
     - the link layer leaving on its own, and a quarantined tag keeping the block out of low power
     - low power
   * - ``test_reset_alone``, ``test_reset_mid_traffic``, ``test_reset_twice_quickly``, ``test_reset_write_first_cycle`` (both builds)
     - no port takes a transfer or returns a credit in reset, full credit return when tl_ready rises, responses from before the reset dropped as stale, AR, AW, W and APB accesses started in the first cycle after reset and completed, and AR, AW and W held valid through reset taken on the first edge that samples ``rst_n`` high
     - reset, R11, R12
   * - ``test_regs_access``, ``test_regs_interrupts``, ``test_regs_log_overflow``
     - every register's reset value and access type from the register header, write-one-to-clear interrupts and irq, the error log and its overflow count
     - registers
   * - ``test_idle_window`` (make ``idle_target``)
     - toggle coverage of the table, timer and reorder storage over 50,000 idle cycles after traffic
     - idle target

Completer timeout under withheld VC 1 credit
--------------------------------------------

``make test_cpl_credit`` runs ``dv/tb/test_cpl_credit.py`` on the bridge build. The link model withholds VC 1 credit from the block's TX side, so no answer of the completer can leave, while two far sources send reads of four beats and writes of one beat and local memory answers within 2 to 6 cycles. The local epoch is 20 cycles (LOCAL_EPOCH_TICKS 20, TIMEBASE_DIV 1). By the interface specification, section Completer, a status 3 answer is then queued between 640 and 916 cycles after the completer took its request while VC 1 has credit. With credit withheld, the completer queues at most 16 read answers and ten write answers and keeps two more beats of each kind in its input registers. An answer in an input register keeps ageing, at most four status 3 answers can wait in the timer's queue besides the two places of the send stage, and a request that is past its timeout when credit comes back can be answered with either status 3 or its local answer.

The test watches the AXI4 master and records the cycle in which each request's local answer is taken (the RLAST or B handshake), and a listener on the link records how and when each request is answered. The far node checks that every answer matches an open inbound request and that read data matches its reference. In every test the test fails when:

* a request is not answered exactly once, or is answered while VC 1 credit is still withheld,
* a status 3 answer leaves earlier than 640 cycles after arrival,
* ``CNT_CPL_LOCAL_TIMEOUT`` or ``CNT_CPL_LATE_DROPPED`` differs at the end from the number of status 3 answers seen,
* ``CNT_CPL_LOCAL_TIMEOUT``, polled over APB throughout the hold, exceeds six or exceeds the number of requests that arrived at least 640 cycles earlier.

With credit present, or withheld for less than 640 cycles, the test also fails when:

* a request whose local answer was taken more than 916 cycles after arrival is answered with data, or one whose answer was taken earlier than 632 cycles is answered with status 3 (640 less 8 cycles for the answer to be queued),
* an answer leaves later than 64 cycles, plus one for each VC 1 beat that left ahead of it, after the cycle it was ready. That is its arrival with credit present, and otherwise the later of the credit return and the cycle its local answer was taken. A status 3 answer is ready 916 cycles after arrival, or at the credit return if that is later.

The three held tests withhold credit until 980 cycles after the last arrival, so every request that is not queued by then is past its timeout. Because nothing can leave, the completer can only queue answers up to its limits and drop the local answers of the six or fewer requests it has timed out. These tests count the local answers taken during the hold by how each request was answered, and fail when:

* the whole reads answered with data are not exactly 16,
* the write answers answered OKAY are fewer than ten with writes alone, or fewer than eight with reads too, or more than twelve,
* more answers are answered with status 3 than the requests timed out by the release plus the two B responses that can still wait in their input register,
* more read beats are taken than four for each whole read plus two,
* an answer leaves later than 64 cycles, plus one for each VC 1 beat ahead of it, after the later of the credit return and the cycle its local answer was taken, whichever its status.

A read answer in the send stage keeps its chunk, as the limit of 16 read answers implies, so with reads and writes mixed the send stage can leave only eight places to write answers.

.. list-table::
   :header-rows: 1

   * - Test
     - Traffic and credit
     - Expected
   * - ``test_cpl_credit_reads_held``
     - 40 reads, credit given back 980 cycles after the last arrival
     - 16 reads answered with data from answers taken during the hold, the other 24 with data or status 3
   * - ``test_cpl_credit_writes_held``
     - 24 writes, as above
     - 10 to 12 writes answered OKAY from answers taken during the hold, the others OKAY or status 3
   * - ``test_cpl_credit_both_held``
     - 24 reads and 12 writes, as above
     - 16 reads and 8 to 12 writes, because each kind has its own limit
   * - ``test_cpl_credit_present``
     - 40 reads and 24 writes, credit throughout
     - no status 3
   * - ``test_cpl_credit_short_hold``
     - 40 reads and 24 writes, credit withheld until 200 cycles after the first arrival
     - no status 3

The target takes about 15 seconds and was run at SEED 1 and SEED 2, with all five tests passing at both. During the hold the counter first rises about 790 cycles after the first arrival and stops at four. In ``test_cpl_credit_reads_held`` 20 whole reads are taken during the hold, 16 of them answered with data and four dropped behind their status 3. The held tests see 20, 10 and 9 status 3 answers at SEED 1, and 20, 9 and 9 at SEED 2.

Returned slots and tokens against low power, reset and failure
---------------------------------------------------------------

``make test_power_returns`` runs ``dv/tb/test_power_returns.py`` on the requester build and ``make test_power_returns_bridge`` on the bridge build. The ingress keeps its own counts of free read slots and local tokens, and the reorder buffer gives them back as the reads and local completions leave on R and B. These tests check that the counts come back whole when those returns meet the low-power handshake, a reset or a destination failure.

Most cases start from a fill. A 64 B read and a write to a destination that holds its responses take the head of two IDs, 63 local requests wait behind them, and 127 reads of 256 B and three of 64 B take the rest of the 512 slots. The fill then shows both limits at the ports: one more 64 B read waits until a single slot is returned, the 64th local request completes, and with a 64th token held the 65th local request waits. All responses are then released at once, so the last slot return and the last token return end the stream a few cycles apart and in changing order. The event of the case is placed against the last completion on AXI, and the next fill shows again that exactly 512 slots and 64 tokens are free.

Every case runs against the reference model, so each request must complete exactly once with its code and data. The port monitor must report nothing, the link model fails a test that sends a message while ``lp_req`` or ``lp_ack`` is high, and no read seen on the TX port may have been allocated between a rise of ``lp_req`` and the fall of ``lp_ack``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test_returns_meet_low_power``
     - ``lp_ack`` 1 to 4 cycles after ``lp_req``, at IDLE_CYCLES 1 and 2, with the next fill's first read presented at every cycle from the last completion through the rise of ``lp_req`` and into ``lp_ack`` high. ``lp_req`` rises no sooner than IDLE_CYCLES allows and at most 40 cycles later, and for each delay the reads land while awake, with ``lp_req`` alone high and with both high
   * - ``test_returns_meet_link_leaving``
     - the link layer leaves low power on its own 0 to 6 cycles after ``lp_ack``, ``lp_req`` follows it down within 16 cycles, and the next fill starts 0 to 4 cycles later
   * - ``test_returns_meet_reset``
     - a reset of one or three cycles whose edge *n* falls in every cycle from the last completion into low power, at ``lp_ack`` delays 1 and 2, and three more while the last reads and local requests are still leaving on R. Software then sets the block up again with a new session, and the fill finds both limits whole
   * - ``test_returns_meet_force_fail``
     - FORCE_FAIL of the destination that held the fill, started 1 to 7 cycles after the last response beat reaches the block or 1 to 9 cycles after the last completion, at ``lp_ack`` delays 1, 2 and 4. The failures must take effect while awake, with ``lp_req`` alone high and with both high. A response that reached the block up to 16 cycles before the failure may be claimed or aborted. The next fill takes its 64th and 65th local tokens with DEST_FAILED requests to the failed destination
   * - ``test_failure_meets_waiting_reads``
     - 128 reads of 256 B hold every slot, and two 64 B reads and a 256 B read to a second destination wait for slots with a local request behind them. A read judged against a failed destination takes a local token and no slots, so a failure with no slot coming back must still complete all three with DEST_FAILED. Then one held read is answered, which frees four slots, and the first FAILED cycle is swept from 8 cycles before that answer to 2 cycles past the send of the second 64 B read
   * - ``test_random_traffic_with_low_power``
     - 3,000 reads, writes and local requests in bursts with quiet gaps, IDLE_CYCLES 1 to 4, ``lp_ack`` and wake-up delays drawn for every handshake, the link leaving on its own, four runs past both limits and, in the bridge, inbound requests. At least 20 handshakes must occur, and a fill ends the test

In the failure sweep, a run with the failure 150 cycles after the answer gives each 64 B read's TX cycle, and its allocation cycle is 6 cycles earlier. A read whose destination is FAILED in its allocation cycle must complete with DEST_FAILED. One allocated before the failure that has not reached the TX port by the first FAILED cycle must complete with NOT_SENT, and one that has must complete with DEST_ABORT_READ. The 256 B read must always get DEST_FAILED, because only two slots are left for it until a 64 B read ahead of it completes, and that happens only after the failure. No waiting read may reach the TX port after the first FAILED cycle. The reference model judges a request at its AR, so the test tells it that a read still waiting when its destination fails may complete with DEST_FAILED, as the interface specification gives in section When a request is judged.

The two targets were run with the default simulator at seed 1.

.. list-table::
   :header-rows: 1

   * - Target
     - Tests passed
     - Run time
   * - ``test_power_returns``
     - 6 of 6
     - 1 min 56 s
   * - ``test_power_returns_bridge``
     - 6 of 6
     - 2 min 25 s

Ends of the ranges
------------------

``make test_ranges`` runs ``dv/tb/test_ranges.py`` on the requester build, and ``make test_ranges_bridge`` runs ``dv/tb/test_ranges_bridge.py`` on the bridge build. These tests put every tag and every local completion slot in use at once, and drive every field of the message header to both ends of its range in each direction. The usual model and scoreboard check them, and a port monitor (``dv/tb/atl_port_monitor.py``) fails a test when R or B drops VALID or changes its payload while it waits for READY.

R and B are held low in random stretches, mostly of 1 to 12 cycles and now and then of 150 to 900 cycles, with spells of 300 to 600 cycles in which READY toggles every cycle or is high one cycle in four (``dv/tb/atl_backpressure.py``). Both are also held low while the first held responses arrive, so the block's output slices keep a beat for hundreds of cycles with the reorder buffer full behind them. TIMEBASE_DIV is 64 in the requester tests, which makes T 215,040 cycles, so nothing times out however long a response or a completion is held.

Note that the interface specification gives no limit on the read data of outstanding reads, but the block takes no further read once 512 beats are outstanding. The tests that fill every tag therefore keep their reads to 512 beats in all, mostly 64 B reads, with writes of 1 to 4 beats beside them.

We do not rely on the reference model's header class to check the completer. ``dv/tb/atl_wire.py`` packs header words straight from the table in the interface specification's section Message header, and the bridge test compares every answer on the link with the word it gives, bit for bit. The specification leaves prot open in responses, the marker in read and write responses, and the status in drain answers, so those three fields are left out of the comparison.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_all_tags_and_local_tokens_many_ids``
     - 512 link requests on 16 IDs (IDs 0 and 255 among them) held at a slow node, then 104 local completions (DECODE, UNSUPPORTED and DEST_FAILED) behind the requests that hold tags 0 and 511, behind the other IDs and on an ID of their own, and 8 link requests that wait for a tag. The responses are released with tags 511 and 0 first, and in a second round with them last
     - exactly-once completion, per-ID order, data and codes with every tag and every local slot in use, ``TAG_COUNT`` at 0 free, at least 64 local completions open at once
   * - ``test_all_tags_and_local_tokens_one_id``
     - 512 link requests and 64 local completions interleaved on ID 0, then 32 more local completions and 6 link requests, answered from tag 511 down to tag 0. A second round on ID 255 answers tags 0 and 511 last
     - the same on one ID, where the whole reorder buffer drains in one burst
   * - ``test_response_header_extremes``
     - at least 8,704 requests (17 per tag) on 32 IDs in all four classes and with every prot value, from node 1,023 to destinations 0 and 1,022, and more until tags 0 and 511 have each been sent under every generation, then 1,088 from node 0 to destination 1,023 with WINDOW_SHIFT 54, so message addresses run from 0 to the last line of a 2\ :sup:`54` byte window and window 1,023 reaches the top line of the address space. Answers to tags 0 and 511 take every status and have every reserved bit set, with stale copies under each of the 15 other generations and another session, and a duplicate after them. Other tags get stale copies one generation off on either side in 5% of answers
     - every request field on the link at both ends of its range, generations 15 and 0 on both sides of the wrap, reserved bits ignored on receipt, codes 0 and 10 to 12 on tags 0 and 511, ``CNT_RSP_STALE`` plus ``CNT_RSP_DUPLICATE`` equal to the copies sent, ``CNT_RSP_CLAIMED`` equal to the requests
   * - ``test_completer_header_extremes``
     - inbound requests on tags 0 and 511 from nodes 0x3FF, 0x0FF, 0x100 and 0x001 to node 0, then from 0x000, 0x0FF, 0x100 and 0x3FE to node 0x3FF (two sources sharing a master ID in each half). Each source and tag sends 20 messages (every generation, wrapping), writes of 64 B and 256 B with their read-backs, every session, class, prot and marker number, reserved bits set in some, the top line of the 64-bit address space, and VC 0 messages of types 3 to 7. Local memory answers OKAY, SLVERR, DECERR or after the latest local timeout (LOCAL_EPOCH_TICKS 16), and leaves RVALID and BVALID low in one cycle in five, between the beats of a burst too. The link advertises the smallest credits allowed (6 on VC 0 and 4 on VC 1), so answers wait for credit beside the requester's writes. Each half ends with a burst of 160 requests at once on tags from both ends of the range, where some reads get SLVERR or DECERR on one or two beats only
     - every completer answer word for word against the specification's layout, statuses 0 to 3, an error status (never OKAY) for a read with a bad beat, the local timeout window, ``CNT_CPL_LOCAL_TIMEOUT`` and ``CNT_CPL_LATE_DROPPED``, other VC 0 types dropped, every RX credit back at the end

Destination changes on a request's way
--------------------------------------

``make test_fail_sweep`` runs ``dv/tb/test_fail_sweep.py`` on the requester build and ``make test_fail_sweep_bridge`` on the bridge build. Every run starts from reset, and the APB port is driven cycle by cycle so that a destination command completes in exactly the planned cycle. The expected code of each request comes from the rule and the cycle counts of the interface specification's section When a request is judged, which sit in one place at the top of the test. A small subclass of the reference model judges each request in its allocation cycle.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test_fail_sweep_read``, ``test_fail_sweep_write``
     - One 64 B read (a 128 B write) to a destination that holds its responses, with FORCE_FAIL completing at every offset from 6 cycles before to 20 after the AR handshake (the last W beat). The code, whether and when the request reached the TX port, exactly one completion, the counters, ``TAG_COUNT`` and the log record of each run, and across the runs the switch from DEST_ABORT to NOT_SENT to DEST_FAILED at exactly the offsets the rule gives
   * - ``test_drain_start_sweep``
     - START_DRAIN swept the same way around a read to the failed destination, with reads to a healthy destination beside it. The read fails with DEST_FAILED and never reaches the link, one marker goes out behind every earlier request, and the drain finishes
   * - ``test_readmission_stream``
     - One read per cycle to a draining destination across its drain answer and release walk, at four phases of DEST_STATUS polling. Exactly one switch from DEST_FAILED to service on the link, no earlier than the answer, each read completed once, and DEST_STATUS agreeing with the switch to the cycle

Random storms
-------------

``make test_storm`` runs ``dv/tb/test_storm.py`` on the requester build, and ``make test_storm_bridge`` runs the same module on the bridge build. Each target runs three storms (``test_storm`` with ``storm`` 1, 2 and 3), each from reset on a seed of its own. A storm is a long run of random traffic in which software fails, drains and re-admits destinations while the remote nodes hold responses, return them late or leave a marker unanswered. The model, the scoreboard and the quarantine watch of the sections above run throughout, and at the end a judge holds the fate of every request to the cycles seen at the ports.

A storm drives the following:

* 3,000 reads and writes of 1 to 4 beats on 48 IDs to 8 destinations, 1% of them to an invalid window and one in five on the address of a completed request. The offered rate changes every 200 to 1,200 cycles, between 5% and 100% of cycles, and R and B are held low in random stretches.
* Every ID in a random class, with EPOCH_TICKS 105, 120, 140 and 160 at TIMEBASE_DIV 1, so T runs from 3,360 to 5,120 cycles. SUSPECT_THRESHOLD is 2, FAIL_THRESHOLD 15, DRAIN_TIMEOUT 4,000 and IDLE_CYCLES 0.
* Remote nodes with latencies between 10 and 310 cycles, and stale, duplicate and malformed copies in up to 3% of responses. About 3% of requests are held (at most 4 per destination and 32 at once) and released well inside T, from 60 cycles before T to 300 after it, 10 to 600 cycles after their timeout has completed, or only by a drain. A copy is dropped unsent once its tag has gone out 8 more times, because the specification forbids one after 16.
* One software action every 150 to 900 cycles, with APB driven cycle by cycle: FORCE_FAIL of an open destination (at most 3 out of service), START_DRAIN once its walk is done (at most 3 drains at once), CLEAR, a command that must be refused, or VC 0 or VC 1 TX credit withheld for 100 to 900 cycles. Traffic is aimed at the destination in a short burst around each FORCE_FAIL and each drain answer.
* Drain markers answered after the held responses come back, answered with the responses still held, or never answered, in which case the drain times out and the answer that arrives afterwards must be dropped. Some answers are sent twice.
* Inbound requests and drain markers from three far sources, which the requester build drops and counts. In the bridge build local memory answers some lines with SLVERR or DECERR, and now and then a fourth source sends a request whose local answer comes after the local timeout (LOCAL_EPOCH_TICKS 105).

When the traffic ends, every held response is released, every failed destination is drained back into service and the block must fall quiet.

The judge works from the rule and the cycle counts of the interface specification's section When a request is judged. FORCE_FAIL and START_DRAIN take effect one cycle after the PREADY of their access, and a re-admission falls between the drain answer and the first DEST_STATUS read that shows HEALTHY. A request is allocated no earlier than 6 cycles after it arrives (its AR handshake, or the later of its AW handshake and its last W beat), and no later than 6 cycles before its header or first beat shows on the TX lanes. Reads keep their AR order and writes their AW order, so the requests around each one in its own channel narrow these bounds further. The storm fails on any of these:

* A request that completed with DEST_FAILED was sent, or its destination was in service in every cycle it can have been allocated.
* A request with any other fate had its destination out of service in every such cycle, or was sent while its destination was out of service.
* No single allocation cycle per request, in the order of its channel, fits every fate in that channel at once.
* A START_DRAIN sends no marker, or a marker with the wrong source or session, or a request that must have been allocated before the drain started leaves after its marker.
* DEST_STATUS leaves FAILED during an abort walk, shows HEALTHY before the drain answer or with strikes, or shows a drain timed out although its answer came, or more than two cycles before DRAIN_TIMEOUT ticks have passed.
* At the end a request has not completed, a destination is still out of service, TAG_COUNT does not show every tag free, or a failure, drain, abort or local completion counter disagrees with the storm (in the bridge build also CNT_CPL_LOCAL_TIMEOUT and CNT_CPL_LATE_DROPPED).
* No request at the edge of a state change was decided by the ports on the DEST_FAILED side, or none on the in-service side, which would mean the storm never tested the rule.

The specification leaves the order between a read and a write free, so the judge does not hold the two channels to one order of allocation. It only prints how many groups of requests that arrived in one cycle fit no single order across both channels. At SEED 1 that is 4 to 8 per storm on the requester build and 1 or 2 on the bridge build.

A few things are left to other tests. The judge does not check the turns that the two queues take, because the ports do not show when a staged write becomes ready. A request whose allocation bounds take in a change of its destination's state may end either way, and the run prints how many did. Timeouts are checked against their lower bound only, and ``make timeout_window`` covers the whole window. A storm has no reset, no low power, no change of the address map or of a class, and no failure by strikes, because the held responses are too few per destination to reach FAIL_THRESHOLD.

.. list-table::
   :header-rows: 1

   * - Option
     - Default
     - Effect
   * - ``SEED``
     - 1
     - storm *n* runs on seed 1,000 x ``SEED`` + *n*
   * - ``ATL_STORM_REQUESTS``
     - 3,000
     - requests per storm
   * - ``ATL_STORM_DUMP``
     - not set
     - each storm writes its requests, state changes, drains, markers and APB commands to ``<value>.<storm>.json``

On the simulator in ``tools/`` at SEED 1 the three storms take about a minute on the requester build and a minute and a quarter on the bridge build. Each prints one line with its requests, cycles, commands, drains, codes and edge decisions, such as ``storm 1 (seed 1001): 3000 requests in 12323 cycles, 6 FORCE_FAIL, 7 START_DRAIN (6 answered, 1 timed out), ...``.

Return order on clustered IDs
-----------------------------

``make test_return_order`` and ``make test_return_order_bridge`` run ``dv/tb/test_return_order.py`` on the two builds. They aim at the reorder buffer's return order where the storms are thin: many requests open at once on IDs in one group of 16 and its neighbours (IDs 12 to 33, 240 to 255 with 0 and 1, and 126 to 129), aborts that become due while answered reads wait on the same and on other IDs, and RREADY and BREADY low about two cycles in three, in stretches of up to 400 cycles.

* ``test_timeouts_and_failure_among_answered`` sends about 2,000 reads, writes and local completions. Four percent of the remote responses are held, so their requests time out, and some of them come back near T or late. One destination goes silent behind 300 cycles of withheld VC 0 credit, is failed by FORCE_FAIL while its late responses return, and is drained back into service.
* ``test_abort_storm_in_one_group`` withholds VC 0 credit for T + 1,200 cycles, so the requests waiting on the clustered IDs time out as NOT_SENT in bulk, while reads sent just before are answered shortly before T and R and B are held low for 500 cycles. A FORCE_FAIL lands in the middle of it.

The model checks every completion for its ID's order, exactly once, its code, its response and its beats and data. The bounds of T to 1.25T after issue and of 1,500 cycles after a failure are each stretched by the cycles in which the channel's ready was low, because a master that holds ready low delays its completions by as long. Each test fails unless it made enough aborts on each set of IDs, held enough requests open at once on them and kept ready low at least half the time. The health thresholds are 0, so no destination fails by strikes. Both targets take under a minute each on the simulator in ``tools/`` at SEED 1.

Read slots and local tokens
---------------------------

``make test_credits`` runs ``dv/tb/test_credits.py`` on the requester build and ``make test_credits_bridge`` on the bridge build. The ingress counts the free read slots and local tokens itself and the reorder buffer hands them back from flops, so these tests check the limits of the interface specification's section Requests at AXI exactly at their edges. The bound checker ``atl_credit_chk`` runs beside them and holds the ingress's counts to the buffer's own.

The tests also check how long a request waits once its slots or its token come back, as the specification's section When a request is judged gives it. The testbench records the R handshakes of reads that took a tag and the handshakes that end local completions, and works out from its own count which handshake frees what a waiting request lacks. It adds the wait from that section to the cycles from allocation to the TX port in the same section's pipeline table, and the waiting read must reach the TX port in exactly that cycle. A local request that waits for a token never appears on the link, so we measure the link read queued right behind it, which is allocated one cycle after the local request. When several waiting reads go one after another, only the first finds the request queue empty, so the others are only checked for not leaving before their slots allow.

Inside the block, ``atl_credit_chk`` finds the same moments from the buffer's own counts: the release of the last slot that the read at allocation needs, and the first token back while all 64 are held. The read or the local request must then be allocated in exactly the cycle that the specification gives, and never sooner (``a_slot_wait_on_time``, ``a_slot_wait_not_early``, ``a_token_wait_on_time``, ``a_token_wait_not_early``). A property stops checking a request once a tag, the request queue, the low-power handshake or the destination's state holds it, or a reset comes. The sampled reset is part of each antecedent, so an attempt that starts at the edge where reset ends never matches, whichever way the simulator treats it.

To show that these checks can fail, we planted four faults in the reorder buffer, each in its own copy of the RTL, and ran ``make test_credits`` on every copy. Each run failed, with the tests and properties below.

.. list-table::
   :header-rows: 1

   * - Fault
     - Tests failed at the TX port checks
     - Properties that fired
   * - Slot return one cycle later (``RELEASE_DELAY`` of 3)
     - 4 of 6
     - ``a_slot_wait_on_time``, and ``a_full_when_idle``, which sees only two stages of the longer release line
   * - Slot return one cycle sooner (``rsv_return`` from the first stage)
     - 4 of 6
     - ``a_slot_wait_not_early``, ``a_slot_wait_on_time``, and ``a_rsv_return_due`` of ``atl_rob_chk``
   * - Token return one cycle later (one more flop on the return to ingress)
     - 4 of 6
     - ``a_token_wait_on_time``, ``a_full_when_idle``, and ``a_local_return_rd`` and ``a_local_return_wr`` of ``atl_rob_chk``
   * - Token return one cycle sooner (returned in the cycle of the handshake)
     - 4 of 6
     - ``a_token_wait_not_early``, ``a_token_wait_on_time``, and ``a_local_return_owed``, ``a_local_return_rd`` and ``a_local_return_wr`` of ``atl_rob_chk``

``test_read_slots_at_the_edge`` and the two reset tests failed with the slot faults, ``test_local_tokens_at_the_edge`` and the reset tests with the token faults, and ``test_random_mix_wraps_credits`` with all four, in its closing probes. We also ran the two late returns once more with the TX port checks taken out of the test. All six tests then passed in cocotb, and each run failed on the simulator's exit status alone, because ``a_slot_wait_on_time`` or ``a_token_wait_on_time`` fired, beside the properties listed above for that fault. Verilator stops at the first failed assertion. With ``SIM=verilator`` the tests pass on the unchanged RTL, the late slot return without port checks stops at ``a_slot_wait_on_time``, and the late token return stops earlier, at ``a_local_return_rd`` of ``atl_rob_chk``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test_read_slots_at_the_edge``
     - 128 reads of 256 B hold all 512 slots and the next read waits. A waiting 256 B read goes only with the fourth returned slot, and requests behind it never pass it. 32 single-beat slots returned back to back let exactly 32 waiting reads go. The first read to go after each return leaves in exactly the cycle that the specification's slot wait gives, and none leaves sooner
   * - ``test_local_tokens_at_the_edge``, ``test_local_token_goes_to_the_oldest``
     - 64 local completions held behind link requests on their IDs, so the 65th local request and every request behind it wait, none fails or is lost, and all complete once and in order. Local completions on R and B meet new local requests in one cycle. A freed token goes to the oldest waiting request, and the link read behind the 65th leaves in the cycle that the token wait of the specification gives
   * - ``test_reset_one_cycle_with_credits_in_use``, ``test_reset_several_cycles_with_credits_in_use``
     - A reset of one and of six cycles with every slot held, tokens in use, R and B held and responses in flight. After it exactly 512 slots and 64 tokens are free again and nothing from before the reset appears
   * - ``test_random_mix_wraps_credits``
     - 6,000 requests on 12 IDs with long R and B stalls, going round the slots about 15 times and the tokens 26 times, against the model, and then the exact limits again, so a leak would show

Resets against the port rules
-----------------------------

``dv/tb/test_reset_ports.py`` checks resets of one cycle and longer against the edges that the interface specification gives in section Clock and reset, on both builds. ``make test_reset_ports`` runs its seven tests on each top (``test_reset_ports_requester`` and ``test_reset_ports_bridge``). Each test places a port monitor (``dv/tb/atl_port_monitor.py``) beside the usual scoreboard. It samples every port at the falling edge and numbers the edges as the specification does, with edge *n* the first to sample ``rst_n`` low and edge *m* the first to sample it high again. It fails the test on any of these:

* A valid, ready or credit output, ``apb_pready``, ``irq``, ``tl_ready`` or ``lp_req`` that is not low in a cycle from edge *n* to edge *m* + 2. In the bridge the master's valids and readies are included.
* ``s_axi_arready``, ``s_axi_awready`` or ``tl_ready`` that is not high right after edge *m* + 2. ``s_axi_wready`` is checked there when an AW was waiting, and ``apb_pready`` when an APB access waited through the reset.
* An AXI, APB or link transfer that completes at an edge from *n* + 1 to *m* + 2.
* A valid that falls without a handshake or a payload that changes while it waits. The block's R and B valids may drop only at edge *n*.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test_reset_one_cycle_mid_traffic``, ``test_reset_two_cycles_mid_traffic``
     - a reset of one and of two cycles with responses, inbound requests and, in the bridge, local memory answers in flight
   * - ``test_reset_long_mid_traffic``
     - a 50-cycle reset in mid-traffic, with the port rules checked through all of it
   * - ``test_reset_around_the_fall``
     - a three-cycle reset, three times, with an APB write to ``SESSION``, an AXI read and write, an inbound request and a response that complete at edge *n* - 1, at edge *n*, or are presented for edge *n* + 1. The first two are discarded by the reset (``SESSION`` reads 0 and the inbound request is never answered). The third set is held, taken at the first edge after the readies rise, and completed in the reset state
   * - ``test_reset_first_cycle_after``
     - AR, AW with its W beat, an APB write and a message on each VC presented as ``rst_n`` rises. AR, AW with its W beat and the APB write complete at the first edge after the readies rise, because the AW has waited through the reset. In the bridge the inbound request is answered, and in the requester it is dropped and counted. A request then waits for the session
   * - ``test_reset_credits``
     - credits in flight both ways at a four-cycle reset, then two credits per cycle per VC from the rise of ``tl_ready`` up to exactly the receive depth, then 1,200 64 B reads that must complete at 0.9 per cycle or better
   * - ``test_reset_in_low_power``
     - a reset with ``lp_req`` and ``lp_ack`` high. ``lp_req`` clears at once, nothing is sent while ``lp_ack`` stays high, and the four-phase order holds afterwards

``make test_reset_local`` runs ``test_reset_with_local_memory`` (``dv/tb/test_reset_local.py``) on the bridge build. Reads and writes from every far source are outstanding at local memory when the block and local memory are reset together, as the specification requires of the integration. New requests on the same AXI IDs must then all be answered, and the port monitor must report nothing.

Short resets at every alignment
-------------------------------

``dv/tb/test_reset_short.py`` pulses ``rst_n`` for one, two and three cycles, one test for each length, under busy traffic with every checker bound. ``make test_reset_short`` runs it on the requester build and ``make test_reset_short_bridge`` on the bridge build. Each test places its resets against events of the kinds below, one reset for each offset, so the units' last reset cycles fall before, on and after each event. The port monitor runs beside the scoreboard. After every reset software writes a new session, the map and an IDLE_CYCLES of 16, and 60 cycles of new reads and writes (and inbound requests in the bridge) must then complete as the reference model says before the next event starts.

.. list-table::
   :header-rows: 1

   * - Event
     - Edge *n*
     - What is in flight
   * - traffic
     - 2 to 7 cycles after 80 cycles of traffic
     - reads and writes at about 0.6 per cycle on four destinations with 20 to 60 cycles of latency, with their responses
   * - health command
     - 0 to 5 cycles after the cycle whose falling edge starts the APB setup phase
     - FORCE_FAIL or START_DRAIN of an idle destination, held through the reset and decoded again after it
   * - map write
     - 0 to 7 cycles after the setup phase starts
     - a write of ``TBL_DATA`` that the APB master drops at the reset, so the table request is left to the reset
   * - drain
     - 0 to 6, 8, 12, 20, 32 and 48 cycles after the setup phase starts
     - START_DRAIN of a FAILED destination, with its marker and answer in flight
   * - low power
     - 2 to 8 and 10 cycles after ``lp_req`` rises
     - the handshake before and after ``lp_ack`` rises, with a read that wakes the port at every other offset
   * - completer (bridge build)
     - 2, 5, 8, 14, 22 and 32 cycles after 40 cycles of inbound requests at about 0.9 per cycle
     - requests at local memory, with 10 to 40 cycles of latency, and responses on their way out

Both targets pass on the simulator in ``tools/`` and with ``SIM=verilator``, with 40 resets in each requester test and 46 in each bridge test. To show that the test reaches the hazard, we ran it on copies of the checkers without the sampled reset terms. The one-cycle test then fails on both builds with ``a_cmd_done`` of the health manager's checker, whose command is sampled at the units' only reset edge, and with ``a_tbl_held_until_ack`` of the register checker, whose table request is pending there. On the bridge build it also fails with ``a_rsp_answered`` and ``a_slot_sent`` of the completer checker. The two- and three-cycle tests pass on those copies, because there the attempt at the last reset edge starts from the reset state. With ``SIM=verilator`` the same copies pass all three requester tests, because Verilator disables that attempt.

Received beats, register strobes and late local drops
-----------------------------------------------------

``make test_rsp_beats`` and ``make test_rsp_beats_bridge`` run ``dv/tb/test_rsp_beats.py`` on the two builds. The link model can put idle cycles after any RX beat and send a message in any number of beats whatever its header says. The reference model judges each response by the beats that were sent, as the interface specification's section Tags, generations and sessions gives.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test_read_okay_with_extra_beats``
     - A 64 B read answered OKAY with len 0 in three beats is counted malformed and the read waits, then completes with its genuine answer. A second read that gets only such an answer times out in its window, and its late answer releases the tag
   * - ``test_read_error_with_four_beats``, ``test_write_response_with_four_beats``
     - SLVERR, DECERR and status 3 read responses in four beats, and write responses in two and four beats, are malformed, and the requests complete with their genuine answers
   * - ``test_read_okay_with_wrong_beats``
     - 256 B and 128 B reads answered in too few or too many beats, with the right beats under a wrong len, with idle cycles inside, and just ahead of the genuine answer
   * - ``test_beats_with_idle_cycles``
     - valid responses with 0 to 9 idle cycles between their beats, back to back, are claimed in per-ID order with their data, and nothing is malformed
   * - ``test_inbound_write_with_wrong_beats`` (bridge build)
     - inbound writes whose beats are not len+1 never reach the AXI master and get no answer, and a valid write from the same source behind them is performed
   * - ``test_four_beat_stream``
     - 64 reads of 256 B answered back to back take one RX beat per cycle, and R keeps at least 95% of the port rate

``make test_reg_strobes`` runs ``dv/tb/test_reg_strobes.py`` on both builds. Every plain register is written with each single-byte PSTRB, and the value read back must merge the selected bytes into the old value within the register's fields. The action registers follow their own rules. Map entries 3, 551 and 1023 written with VALID clear read back their destination, and a destination staged that way goes live by read-modify-write, which the model checks on the TX port. ``make test_cpl_late`` runs ``dv/tb/test_cpl_late.py`` on the bridge build with a local epoch of 16 cycles. Local memory holds the answers of three reads and three writes past their status 3 answers and then returns their last R beats and B responses in the same one, two or three consecutive cycles, and CNT_CPL_LATE_DROPPED must grow by 2, 4 or 6.

Unit tests of the port flops
----------------------------

The testbenches of the ingress, the reorder buffer, the link interface and the completer drive ``port_en`` beside the unit reset, as ``atl_reset`` does at the top. The tests below check the output flops and the reset of each unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Test
     - What it checks
   * - ingress
     - ``readies_full_rate_and_port_enable``
     - one AR per cycle over 64 reads, one W beat per cycle across 16 four-beat writes with the first beat one cycle after the first AW, and ``port_en`` low for six cycles and for one in mid-traffic. No ready is high in a cycle after one with ``port_en`` low, the readies are back one cycle after it rises, and no request or beat is lost or repeated
   * - reorder buffer
     - ``test_backpressure_output_stage``
     - random and patterned R and B ready. Every beat and every B is returned once and in order, and held while stalled
   * - reorder buffer
     - ``test_port_en_drop``
     - ``port_en`` falls one or two cycles ahead of unit resets of 1, 2 and 5 cycles while R and B both show a response. The valids drop at the next edge and stay low through the reset, and an append in the first cycle after it is taken and gets tag 0
   * - link interface
     - ``test_credit_return_after_reset``
     - resets of 1, 2 and 5 cycles, after which ``tl_ready`` rises after edge *m* + 2 and exactly the receive depth comes back as credit
   * - link interface
     - ``test_reset_pulse_mid_message``
     - a one-cycle reset in the middle of a message leaves the TX valids low until ``tl_ready`` rises
   * - link interface
     - ``test_lp_req_across_reset``
     - a reset in low power clears ``lp_req`` at once, and nothing is sent while ``lp_ack`` stays high
   * - completer
     - ``test_reset_pulse_in_flight``
     - a one-cycle reset while local memory holds AR, AW and W drops them at once
   * - completer
     - ``test_read_full_rate``
     - 64 B reads leave on AR one per cycle and R is taken as it comes, also under stalls
   * - health manager
     - ``test_drain_low_power``
     - a drain started in low power is timed only once the link is up again, so a wake-up longer than the drain timeout still lets the answer in
   * - ingress
     - ``pipeline_latencies``
     - the cycle counts of the interface specification's section When a request is judged, for reads and for writes of one and four beats
   * - ingress
     - ``health_change_in_every_pipeline_cycle``, ``head_held_for_credit_while_destination_fails``
     - a failure and a re-admission in every cycle from the AR to after the grant, while allocation waits for a tag or for low power, and while the head waits for credit, each against the unit model's judgement in the allocation cycle and at the head
   * - ingress
     - ``credits_at_zero_with_same_cycle_return``, ``reset_in_mid_traffic_with_credits_out``
     - the last read slot taken in the cycle one comes back, two local returns and a local allocation in one cycle, and full counts after a reset with credits out
   * - reorder buffer
     - ``test_credit_return_at_zero``, ``test_two_local_returns``, ``test_slots_exhausted``, ``test_reset_returns_in_flight``
     - every slot and local token returned exactly once, on its own lane and no earlier than its slot has passed the free list, with the environment allocating only what came back, and no stale return after a reset
   * - health manager
     - ``test_lookup_every_change``, ``test_lookup_one_update``, ``test_lookup_reset``
     - every kind of state change with the destination on all four lookups and with the lookups moving every cycle, a command, both strike ports and a clear in one update, and the answers through a reset

The reorder buffer's bench (``make test_unit_rob``) has 40 tests, all checked against its model in ``dv/unit/rob/rob_model.py``. Seven directed tests aim at cycles in which the walk changes an ID's state late: a walk stop in the cycle that another ID of its group of 16 becomes ready (``test_walk_stop_group_completion_read`` and ``_write``), the take of an ID's last aborted token with tokens ready behind it and aborts on other IDs (``test_last_abort_taken_read`` and ``_write``), an abort that completes in the cycle the aborted token ahead of it is taken (``test_abort_at_take_read`` and ``_write``), and reads and writes on shared IDs with aborts on both channels (``test_both_channels_shared_ids``). Four seeded random tests append several tokens per ID on clustered IDs, complete them from all five sources, often in one cycle, and drive R and B ready in random runs, long stalls and single-cycle pulses. They use IDs 0 to 15, all in one group (``test_random_group_one``), IDs 14 to 17 across a group border (``test_random_group_border``), IDs 250 to 255 and 0, where the pick wraps (``test_random_group_wrap``), and all 256 IDs (``test_random_group_all``). Besides the model, they check the pick order at the list ports and that at most 14 normal responses leave on a channel once a token served with priority has its turn. Each of these eleven tests fails if it never reached the case it aims at.

Unit tests of the shared modules
--------------------------------

The register slice ``atl_reg_slice`` and the gated flop bank ``atl_gated_bank`` have unit tests of their own, written from the contracts of the two modules. Each target builds its module once per parameter set, with the parameters given as ``-G`` options, and runs the same tests on every build. Expected values come from a Python queue or array model. A cycle watchdog fails any test still running after 40,000 cycles.

``make test_unit_reg_slice`` builds the slice at WIDTH 16 with the six settings below and runs the same tests on each. The first four cover SKID and GATE_VALID with the other parameters at their defaults. The last two are the settings of the reorder buffer's R output slice and of the completer's R input slice.

.. list-table::
   :header-rows: 1

   * - Target
     - SKID
     - GATE_VALID
     - GATE_READY
     - EAGER_LOAD
     - GATE_CLOCK
   * - ``test_unit_reg_slice_skid_gated``
     - 1
     - 1
     - 0
     - 0
     - 0
   * - ``test_unit_reg_slice_skid_ungated``
     - 1
     - 0
     - 0
     - 0
     - 0
   * - ``test_unit_reg_slice_plain_gated``
     - 0
     - 1
     - 0
     - 0
     - 0
   * - ``test_unit_reg_slice_plain_ungated``
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ``test_unit_reg_slice_rob_r_out``
     - 0
     - 1
     - 0
     - 0
     - 1
   * - ``test_unit_reg_slice_completer_r_in``
     - 1
     - 0
     - 1
     - 1
     - 0

Inputs change at the falling edge and fresh random data is offered every cycle, taken or not, so with EAGER_LOAD 1 the data registers often hold data that no beat carried. In every cycle the bench checks the following:

* ``out_valid`` is high exactly when the model holds a beat, and with GATE_VALID 1 also ``port_en`` was high at the last edge. While ``out_valid`` is high, ``out_data`` equals the oldest beat. Its value while ``out_valid`` is low is not checked.
* ``in_ready`` is high when the skid entry is empty in the model (SKID 1), or equals ``!full || (out_valid && out_ready)`` (SKID 0). With GATE_READY 1 it is high exactly when ``port_en`` and ``rst_n`` were high at the last edge and the skid entry of the model was empty after it, so it is low in the cycle after ``port_en`` or ``rst_n`` was low.
* ``out_valid``, ``out_data`` and, with SKID 1, ``in_ready`` do not change between edges.
* The model never holds more than 2 beats (SKID 1) or 1 beat (SKID 0).

GATE_CLOCK changes nothing at the ports, so its build runs the same checks, which fail if a clock gate stays shut when its register must load. With GATE_READY 1 each test starts with one idle cycle after reset, because ``in_ready`` is low then. At the end of each test every beat taken has come out once and in order, apart from those that a reset emptied.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test_random_traffic``
     - 5,600 cycles in seven phases, with ``in_valid`` and ``out_ready`` each high in 10% to 100% of cycles
   * - ``test_full_throughput``
     - 64 beats offered back to back with ``out_ready`` held high are taken in 64 cycles and all out one cycle later, and 64 more from a full slice leave in 64 cycles
   * - ``test_port_enable_low_mid_traffic``
     - ``port_en`` low for 1 to 40 cycles in random traffic, then for 7 cycles behind a full slice, with ``out_ready`` high in all but the first. With GATE_VALID 1 ``out_valid`` is low from the cycle after ``port_en`` falls to the cycle after it rises, and the slice keeps all its beats, which come out afterwards
   * - ``test_reset_mid_traffic``
     - resets of 1 to 4 cycles, each with the slice full, empty it, and a beat offered in the first cycle after reset is taken and comes out in the next. With GATE_READY 1 that beat is refused in the first cycle and taken in the second
   * - ``test_port_enable_low_behind_full_slice``
     - ``port_en`` low for 1 to 15 cycles behind a full slice, with a beat offered and ``out_ready`` high in every cycle. With GATE_VALID 1 only the beat shown at the edge before the window leaves. In the completer form (GATE_VALID 0, GATE_READY 1) the held beats all leave, nothing is taken and ``in_ready`` is low from the second cycle of the window. With neither gate a beat leaves in every cycle of the window
   * - ``test_port_enable_random``
     - 3,000 cycles of random traffic in five phases, with ``port_en`` low in windows of one cycle and longer, in over a quarter of the cycles

``make test_unit_gated_bank`` builds the bank at the four configurations below. The wrapper ``tb_atl_gated_bank`` gives ``q`` as one flat vector.

.. list-table::
   :header-rows: 1

   * - Target
     - WIDTH
     - DEPTH
     - GROUP_SIZE
     - RESET
     - RESET_VALUE
   * - ``test_unit_gated_bank_d8_g2_noreset``
     - 16
     - 8
     - 2
     - 0
     -
   * - ``test_unit_gated_bank_d8_g2_reset``
     - 16
     - 8
     - 2
     - 1
     - 0xA5C3
   * - ``test_unit_gated_bank_d12_g4_noreset``
     - 12
     - 12
     - 4
     - 0
     -
   * - ``test_unit_gated_bank_d12_g4_reset``
     - 12
     - 12
     - 4
     - 1
     - 0x5A7

Inputs change just after the rising edge, while the clock is high, so a gate whose enable is not latched would open in mid-cycle. Every entry is compared with the model in every cycle, and ``q`` must not change between edges. An entry without reset is unknown until it is written, so until then it only has to keep the value it was first seen with.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test_random_writes``
     - about 3,000 cycles of writes at rates from 10% to 100%, bursts into each group and across each group boundary, one entry written in consecutive cycles, every entry in address order, and writes to addresses past DEPTH (12 to 15 at DEPTH 12), which must change nothing
   * - ``test_reset_mid_traffic``
     - resets of 1 to 5 cycles in mid-traffic, each followed by a write in the first cycle after it. With RESET 1 no write is offered in reset and every entry then holds RESET_VALUE. With RESET 0 writes go on through the reset and land, and no entry changes otherwise
   * - ``test_gate_enables``
     - the ``en`` input and the gated clock of every clock gate in every cycle. The bench finds the gates by looking up the ports of ``atl_clock_gate`` below the bank, so it uses no internal names, and needs one per group. In a write cycle exactly one gate is enabled and pulses, always the same one for a group, without a write none is, and in reset with RESET 1 all are

Both targets pass on the simulator in ``tools/`` and with ``SIM=verilator``. To show that the tests can fail, we applied faults to copies of the two modules and ran both targets on the simulator in ``tools/``. Every slice fault failed the slice tests: skid data never loaded, the skid entry never marked full or not cleared by reset, ``out_valid`` not gated by ``port_en``, ``in_ready`` taken from the port register instead of the skid entry, the SKID 0 ready without its ``out_valid && out_ready`` term, and the port register not refilled from the skid entry or loaded from ``in_data`` while the skid entry holds a beat. Every bank fault but one failed the bank tests: each gate driven by the next group's enable, a write landing at ``waddr + 1``, no gate enable in reset, a reset value of 0, a group range one entry too wide, a gate's test enable tied high, and a group enable that ignores ``we``. The last three are seen only by ``test_gate_enables``. The fault that survived drops ``we`` from the entry's own write condition. It is equivalent, because a group's clock runs only in reset or in a cycle that writes that group. A run on Verilator of three of these faults failed too.

Cover points
------------

Each cover point below must be hit at least once by ``make coverage``, and the run fails on one that is never hit or is in no build. The first group is bound to the shared core (``atl_core_cover``) and to the request queue head (``atl_ingress_tx_cover``) in the coverage builds of both tops. The second group sits in the bound checkers of the units, so the unit benches reach them too. The third group, at the end of the table, is bound to the shared core by ``atl_pipeline_cover`` and watches the health lookups, allocation, the head of the request queue and the ingress's slot and token counts, so only the top-level tests reach it. The counts are read from Verilator's coverage data.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
     - Expected from
   * - ``c_response_meets_timeout``
     - A response reaches the table in the cycle a timeout abort names the same tag
     - ``test_response_meets_timeout``, ``test_r4_same_cycle_exactly_once``
   * - ``c_late_response``
     - A late response to a quarantined tag is counted and releases the tag
     - ``test_timeout_silent_destination``, ``test_late_response_after_generation_wrap``
   * - ``c_fail_while_waiting_credit``
     - The head of the request queue waits for its lane, then is aborted because its destination failed
     - ``test_fail_while_waiting_for_credit``
   * - ``c_write_unknown``
     - A write completes with WRITE_UNKNOWN
     - ``test_write_timeout_unknown``
   * - ``c_late_response_in_drain``
     - A late response arrives while a drain is in progress
     - ``test_drain_with_late_responses``
   * - ``c_all_tags_outstanding``
     - No tag is free
     - ``test_fail_target``, ``test_tags_quarantined``
   * - ``c_all_tags_quarantined``
     - All 512 tags are quarantined
     - ``test_tags_quarantined``
   * - ``c_stale_response``, ``c_duplicate_response``, ``c_malformed_response``
     - The matcher drops a stale, a duplicate and a malformed response
     - ``test_bad_responses``
   * - ``c_dest_suspect``, ``c_dest_failed``
     - A destination turns SUSPECT, and FAILED
     - ``test_strikes_suspect_then_failed``
   * - ``c_drain_done``, ``c_drain_timeout``
     - A drain answer re-admits a destination, and a drain times out
     - ``test_drain_after_walk``, ``test_drain_timeout``
   * - ``c_completer_local_timeout``, ``c_completer_late_dropped``
     - The completer answers with a local timeout, and drops the late local response
     - ``test_bridge_local_timeout``
   * - ``c_low_power``
     - The link layer acknowledges the low-power request
     - ``test_power_idle_entry``
   * - ``c_reads_back_to_back``, ``c_write_beats_back_to_back``
     - Read requests on the header lane, and write beats on the data lane, in consecutive cycles
     - ``test_random_traffic``, unit ``ingress``
   * - ``c_head_abort``, ``c_buffer_full``
     - A queued request is aborted at the head, and the write-data buffer is full
     - unit ``ingress``
   * - ``c_discard_without_send``
     - An ABORTED_UNSENT head is discarded in a cycle where it could not launch
     - unit ``ingress`` (``aborted_write_discarded_without_credit``)
   * - ``c_back_to_back_claims``
     - The matcher claims responses in consecutive cycles
     - ``test_random_traffic``
   * - ``c_both_lanes``, ``c_walk_done``
     - Both abort lanes of the timeout engine are busy in one cycle, and a destination walk finishes
     - unit ``timeout``, ``test_dest_fail_and_drain``
   * - ``c_refused``, ``c_all_drains``
     - A health command is refused, and every drain slot is busy
     - unit ``health``
   * - ``c_w_with_aw``, ``c_w_with_aw_burst``
     - A W beat is taken in the cycle its AW is taken, for a single-beat write and for a burst
     - unit ``ingress``
   * - ``c_log_steal``
     - A queued error log record has waited LOG_WAIT_LIMIT cycles and takes a cycle from the matcher
     - unit ``ort`` (``test_log_wait_bounded``)
   * - ``c_alloc_in_read_cycle``, ``c_alloc_in_judge_cycle``, ``c_stage_mark_dropped``
     - An allocation into the timer word that the sweep reads in that cycle, and in the cycle it is judged, and a mark dropped in the mark stage because its tag left its state
     - unit ``timeout`` (``test_allocation_around_read``, ``test_mark_reuse_window``)
   * - ``c_drain_dropped``
     - A drain answer is dropped and counted in CNT_DRAIN_DROPPED
     - unit ``health``, ``test_log``
   * - ``c_lookup_forwarded``
     - A health lookup answer differs from the state its destination had in the cycle it was shown, because a change of that cycle was forwarded into it
     - unit ``health`` (``test_lookup_every_change``)
   * - ``c_s4_state_change_while_held``, ``c_head_fails_on_arrival``
     - The allocation stage waits while its destination changes state, and a head's destination is FAILED in its first cycle at the head
     - unit ``ingress`` (``health_change_in_every_pipeline_cycle``), ``test_fail_sweep``
   * - ``c_rsv_return_at_zero``, ``c_two_local_returns_with_take``
     - A read slot comes back while the ingress holds none, and two local tokens come back in a cycle in which a local request takes one
     - unit ``ingress`` (``credits_at_zero_with_same_cycle_return``), ``test_credits``
   * - ``c_forward_to_stage4_first``, ``c_forward_to_stage4_held``
     - A change of state in this cycle is forwarded into the lookup answer that stage 4 judges by in the next cycle, for a link request entering stage 4 and for one waiting there
     - ``test_fail_sweep``, and ``test_review`` (``test_case5_health_rechecked_at_allocation``) for a waiting request
   * - ``c_forward_to_head_first``, ``c_forward_to_head_held``
     - The same for a link request that becomes the head of the request queue, and for a head that waits
     - ``test_fail_sweep``, and ``test_timeout`` (``test_fail_while_waiting_for_credit``) for a waiting head
   * - ``c_fail_in_alloc_cycle``, ``c_drain_start_in_alloc_cycle``
     - A link request is judged in the first cycle in which its destination is FAILED (from HEALTHY or SUSPECT), or DRAINING, and completes with DEST_FAILED
     - ``test_fail_sweep`` (``test_fail_sweep_read``, ``test_fail_sweep_write``, ``test_drain_start_sweep``), ``test_review``
   * - ``c_readmission_in_alloc_cycle``
     - A request takes a tag in the first cycle in which its destination is HEALTHY again after a drain
     - ``test_fail_sweep`` (``test_readmission_stream``)
   * - ``c_slot_return_with_reserve``, ``c_slots_empty_return_read_waiting``
     - A read slot comes back in a cycle in which a read reserves its slots, and while the ingress holds none and a link read waits in stage 4
     - ``test_credits``
   * - ``c_read_goes_on_last_slot``
     - A waiting read has one slot fewer than it needs when a slot comes back, and is allocated in the next cycle
     - ``test_credits``, ``test_ranges``
   * - ``c_token_return_with_take``
     - A local token comes back in a cycle in which a local request takes one
     - ``test_credits``, ``test_fail_sweep``
   * - ``c_tokens_all_held_with_return``, ``c_tokens_all_held_local_waiting``
     - All 64 local tokens are held and one comes back, and a request that completes locally waits for one
     - ``test_credits``, ``test_ranges``
   * - ``c_head_discarded_first_cycle``
     - A head of the request queue is discarded in its first cycle at the head
     - ``test_fail_sweep``, ``test_timeout``

Running
-------

``make test`` runs every unit test, every top-level functional test and the five measurement targets on the simulator named in ``tools/``, apart from ``idle_target`` and the link and table unit benches, which always run on Verilator. ``SIM=verilator`` runs the same tests on Verilator. The model's own unit tests run as ``test_model``. The targets run in parallel, ``TEST_JOBS`` at once (the number of cores by default), each with its output in ``build/results/<target>.log``. Each measurement target fails on a miss of its requirement and can also be run alone: ``make perf`` and ``make perf_bridge`` print one line per case, such as ``perf one_id: 100.00``, and fail below 95%, ``make timeout_window`` prints the earliest and latest completion per setting in units of T and fails outside T to 1.25T, ``make fail_target`` prints the worst completion time after the failure and fails above 1,500 cycles, and ``make idle_target`` prints the toggles seen in storage and fails on any. Results go to ``build/`` unless ``BUILD`` says otherwise.

At the end ``make test`` reads every cocotb results file that its targets wrote, prints one line per target and then the total as ``N passed, N failed``. Each failure is printed with its target, its build and its test name (``FAIL test_unit_gated_bank unit_gated_bank_d12_g4_reset: test_atl_gated_bank.test_gate_enables``). A failure listed under Failing tests in the known-issues list for the same build and test is counted as a known failure and does not fail the run. A target that leaves no results, or fails without a failing test, counts as one failure.
