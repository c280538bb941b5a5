Design review record
====================

The plan was reviewed before design work by reviewers who had no part in it and worked concrete cases through it. A second review of the plan added cases 1 to 6 at the end of the table, and the Murphi models added their own counterexamples (M and P rows). Every fault below was fixed in the plan or the design, except M5, which is a rule on the link layer and the remote node. Later changes to the timeout pipeline, the error log capture and the low-power wake were reviewed the same way (C rows), and the L rows are faults that tests of those changes found. The registered reset was reviewed the same way (S rows), and so was the move of allocation and fast fail to registered inputs (A rows). The framing of received messages by their real beats was reviewed the same way (B rows), and B1, B2 and B5 are faults that tests and synthesis found around it. Every B row was fixed except B4, which is a rule on the link layer. Any test that fails is listed in the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - A 256 B write whose W data comes late sits at the head of the request queue and every read behind it waits.
     - high
     - An AW waits in a staging queue until its W beats are buffered.
     - ``test_top.test_write_data_withheld``, ``test_ingress.reads_stream_behind_withheld_write``
   * - R2
     - The matcher reads OUTSTANDING, the sweep quarantines the tag that cycle, and the claim a stage later is dropped, so the late response is lost.
     - high
     - The table judges every event in the cycle it applies it, and a same-generation response to a QUARANTINED tag is a late response.
     - ``test_review.test_r2_late_response_after_abort``, ``test_timeout.test_response_meets_timeout``
   * - R3
     - A PENDING write is aborted while it waits for credit, then credit comes and it goes out anyway.
     - high
     - TX launches only on the table's grant in that cycle, and a grant beats a same-cycle abort, which then quarantines the tag.
     - ``test_review.test_r3_timeout_while_waiting_for_credit``, ``test_timeout.test_fail_while_waiting_for_credit``
   * - R4
     - A response and a timeout reach one tag in one cycle, and the token completes twice.
     - high
     - Only a successful abort produces the error completion, the strike and the log record.
     - ``test_review.test_r4_same_cycle_exactly_once``, formal proof ``make formal`` (exactly once)
   * - R5
     - One completion write port for matcher, aborts and local completions makes aborts finish after 1.25T.
     - high
     - Completion state in flops with a write port per source, and separate next-pointer RAMs for R and B.
     - ``test_review.test_r5_window_with_full_rate_traffic``
   * - R6
     - With one abort lane and T = 16E, a walk of 384 aborts and 4-beat error reads push a timeout to about 1.32T.
     - high
     - Non-stalling sweep into an expired map, two emission lanes, priority return of aborted tokens, T = 32E.
     - ``test_review.test_r6_window_with_walk_and_long_reads``, ``test_targets.test_timeout_window``
   * - R7
     - The single-ID return chain is about 3.0 ns in one cycle, and two cycles halve single-ID throughput.
     - high
     - Speculative pointer walk with done checked one stage later.
     - ``test_perf.test_perf_one_id``, ``test_atl_rob.test_full_rate_one_id``, ``make synth``
   * - R8
     - Strike counters in a RAM lose strikes or delay them past 1.25T.
     - high
     - Strike counters in flops.
     - ``test_health.test_strikes_suspect_then_failed``
   * - R9
     - One completer slot list per ID mixes reads and writes, and a B that overtakes an earlier read's R data is matched to the read.
     - high
     - A read list and a write list per ID.
     - ``test_bridge.test_bridge_write_before_read``, ``test_atl_completer.test_writes_overtake_reads``
   * - R10
     - lp_req rises, then a remote request arrives and its response cannot be sent.
     - high
     - Any RX beat, busy completer slot or waiting TX message drops lp_req, and the handshake has four phases.
     - ``test_power.test_power_entry_inbound``, ``test_power.test_power_exit``, ``test_atl_link.test_low_power_wake_every_cycle``
   * - R11
     - After a reset, a response from before it matches a new request on the same tag and generation.
     - high
     - Reset invalidates the session, link requests wait for a new one, and a different value is required.
     - ``test_top.test_reset_mid_traffic``, ``test_reset.test_reset_mid_traffic``
   * - R12
     - After a reset the link layer keeps old credits and the RX queue overflows.
     - high
     - ``tl_ready``, low in reset, and full credit return on both sides when it rises.
     - ``test_top.test_reset_with_credits``, ``test_atl_link.test_credit_init_and_reset``
   * - R13
     - The sweep judges a newly allocated entry by its previous owner's epoch.
     - medium
     - Timer writes go through a write register. A write made a cycle before the read, or in the read cycle, is forwarded into the judge stage, and an allocation in the judge cycle is masked because its tag is free then.
     - ``test_review.test_r13_timer_write_meets_sweep``, ``test_atl_timeout.test_same_cycle_allocation``, ``test_atl_timeout.test_allocation_around_read``
   * - R14
     - A short-timeout request waits behind a same-ID request with a long timeout.
     - medium
     - The class comes from a table indexed by AXI ID.
     - ``test_review.test_r14_class_per_id``
   * - R15
     - A destination returns to HEALTHY before its release walk ends, and the walk releases a new request's tag.
     - medium
     - The destination stays DRAINING until the release walk has finished.
     - ``test_review.test_r15_drain_answer_then_new_requests``, ``test_atl_health.test_force_fail_and_drain``
   * - R16
     - Header-only requests and completer data share one link beat per cycle, so serving memory halves the read rate.
     - medium
     - A header lane beside the data lane.
     - ``test_perf_bridge.test_perf_bridge_many_ids``
   * - 1
     - TX discards a PENDING request to a FAILED destination without completing it, and its ID hangs.
     - high
     - TX discards only ABORTED_UNSENT heads. A PENDING head to a FAILED destination is first aborted by the table with NOT_SENT.
     - ``test_review.test_case1_pending_requests_of_failed_destination``, Murphi M1 and P1
   * - 2
     - An unsupported write longer than the write buffer blocks the write channel for good.
     - high
     - The AW is checked before staging, and an unsupported write's W beats are dropped unbuffered.
     - ``test_top.test_local_completions`` (AWLEN 63)
   * - 3
     - A stale expired-map bit aborts the next request on the tag.
     - high
     - The maps are masked with the table's live and quarantined vectors every cycle. A mark is kept only if its tag holds its state in the judge cycle and in the cycle it enters the map, and the lanes offer only tags still in that state.
     - ``test_review.test_case3_marks_cleared_before_reuse``, ``test_atl_timeout.test_marks_cleared``, ``test_atl_timeout.test_mark_reuse_window``, Murphi P2
   * - 4
     - A response from before one or two resets releases a quarantined tag or completes a new request.
     - high
     - The session is compared for QUARANTINED tags too, and a session value is reused only after every destination used under it has drained.
     - ``test_review.test_case4_session_checked_in_quarantine``, Murphi M3 and M4
   * - 5
     - A request waiting for a tag passes its destination's failure and follows the drain marker.
     - high
     - The request is judged against its destination's health in its allocation cycle.
     - ``test_review.test_case5_health_rechecked_at_allocation``, Murphi M2
   * - 6
     - Answered reads ahead of an aborted read on its ID wait in the normal ready queue and push the error past 1.25T.
     - medium
     - Tokens ahead of an aborted token on its ID are returned with priority.
     - ``test_review.test_case6_tokens_ahead_of_abort``, ``test_atl_rob.test_priority_ahead_of_abort``
   * - M5
     - A duplicate response held back past 16 allocations of its tag completes a new request.
     - medium
     - No generation width can catch it. The interface specification requires the link layer and the remote node never to deliver such a copy.
     - Murphi model ``messages`` (assumed rule)
   * - P3
     - The R engine starts a token in the cycle the next one is appended behind it and follows a stale next pointer.
     - high
     - A same-cycle next-pointer write is forwarded to the RAM output register.
     - ``test_atl_rob.test_p3_append_at_start_read``, ``test_atl_rob.test_p3_append_at_start_write``
   * - P4
     - The last token of an ID is returned in the cycle a new one is appended, and the new one is lost.
     - high
     - An append in the cycle of the last pop becomes the head.
     - ``test_atl_rob.test_p4_append_at_last_take_read``, ``test_atl_rob.test_p4_append_at_last_take_write``
   * - P5
     - A token done behind the head is pushed by head-while-done and also taken by the walk, so it returns twice.
     - high
     - Head-while-done is skipped when the walk moved the head.
     - ``test_atl_rob.test_p5_done_behind_head_read``, ``test_atl_rob.test_p5_done_behind_head_write``
   * - P6
     - A read enters allocation in the cycle its destination fails. Without the change forwarded into the lookup answer, the answer still reads HEALTHY in the first FAILED cycle and the read gets a tag.
     - high
     - Each answer flop loads the destination's state after the cycle's own changes (A1).
     - ``make model`` (``pipeline_lookup_forward``), ``test_fail_sweep.test_fail_sweep_read``, ``test_atl_health.test_lookup_every_change``
   * - P7
     - Allocation judges a request in its first cycle by its own lookup port, which still answers for the destination of the request before it, so a read to a failed destination gets a tag.
     - high
     - In its first cycle the allocation stage takes the answer to the destination that stage 3 showed.
     - ``make model`` (``pipeline_fresh_select``), ``test_ingress.health_change_in_every_pipeline_cycle``
   * - P8
     - The same at the head: a read that reaches the head in the cycle its destination fails is judged by the answer for the previous head and is sent while FAILED.
     - high
     - In its first cycle at the head a request takes the answer to the destination it showed from the pre-head.
     - ``make model`` (``pipeline_head_fresh``), ``test_ingress.head_held_for_credit_while_destination_fails``, ``test_fail_sweep.test_fail_sweep_read``
   * - P9
     - A read slot comes back in the cycle another read allocates, and the allocation's update of the count wins, so the returned slot is lost for good.
     - medium
     - The count takes the allocation and the return in one update.
     - ``make model`` (``pipeline_return_and_alloc``), ``test_ingress.credits_at_zero_with_same_cycle_return``, ``test_credits.test_random_mix_wraps_credits``
   * - L1
     - Response headers arrive every cycle, even stale ones, so the context RAM port is never idle. A queued error log record whose tag is already in the free list never reads its context, and allocation stops for good.
     - high
     - After LOG_WAIT_LIMIT (16) cycles of waiting the log takes one cycle from the matcher, whose ready falls for that cycle.
     - ``test_ort.test_log_wait_bounded``, checker assertion on the wait bound
   * - L2
     - Software starts a drain while ``lp_req`` and ``lp_ack`` are high. The marker is never sent, so the drain can only time out.
     - high
     - A drain in flight wakes the link.
     - ``test_log.test_drain_started_in_low_power``
   * - L3
     - The link layer withholds VC 0 credit while AXI writes keep coming, and the write at the head of the request queue times out. Its tag goes ABORTED_UNSENT and its error is returned, but TX showed the head to the table only with credit, so it never left. The write data buffer stayed full and AWREADY and WREADY stayed low for as long as the credit was withheld.
     - high
     - TX shows every link head to the table and says with ``req_send`` whether it could launch. Only the grant needs ``req_send``, so an aborted head is discarded without credit and its tag and buffer slots are freed.
     - ``test_reset_ports.test_reset_credits``, ``test_ingress.aborted_write_discarded_without_credit``, ``test_ort.test_head_without_send``
   * - C1
     - A PENDING tag of a failed destination reaches the TX head in the cycle its lane abort (walk or timeout) arrives, and both aborts succeed, so the request completes twice.
     - high
     - Already handled. The lane judges the tag after the TX-head abort of the same cycle, sees it free and drops its abort.
     - ``make formal`` (``ort_safety``, exactly-once completion with the TX-head abort and both lanes as free inputs)
   * - C2
     - Requests already due for timeout when their destination fails complete as timeouts, with strikes and log records, while the specification gave only the destination-abort codes.
     - medium
     - The specification allows either code for such a request, each with its own side effects.
     - ``test_due_fail.test_due_fail_read``, ``test_due_fail.test_due_fail_write`` (failure forced before, at and after the timeout, swept cycle by cycle across the meeting)
   * - C3
     - The free list is held for a queued log record while nothing is live, and ingress might take that for the every-tag-quarantined case and fail a request with TAGS_QUARANTINED.
     - medium
     - Already handled. The case is decided on all 512 quarantine bits, so a held free list is waited out.
     - ``test_log.test_log_late_release_with_tag_reuse``
   * - C4
     - A health manager record written while table records wait in the queue takes a place in the log, and the last queued table record is dropped, against the rule that queued records all reach the log.
     - low
     - The register map says that a health manager record can take such a place.
     - None, the rule was corrected
   * - C5
     - A drain started in low power runs its timer while the link wakes up, so a slow wake-up can time the drain out before its marker is sent.
     - low
     - The drain timers stand still from the rise of ``lp_req`` until ``lp_ack`` has fallen again.
     - ``test_drain_power.test_drain_low_power_slow_wake``, ``test_atl_health.test_drain_low_power``
   * - S1
     - ``rst_n`` is low for one cycle. The neighbours leave reset at once, but the output flops still carry the old state for two more cycles, so the completer's AW and first W beat reach local memory, the delayed reset then erases the burst, and RVALID drops without a handshake.
     - high
     - Every valid, ready and credit output flop is cleared by ``rst_n`` itself and held clear until the units have left reset, so every port is idle from the cycle after ``rst_n`` is first sampled low, for a reset of any length.
     - ``test_reset_ports.test_reset_one_cycle_mid_traffic``, ``test_reset_ports.test_reset_two_cycles_mid_traffic``, ``test_reset_ports.test_reset_first_cycle_after``, each on both builds
   * - S2
     - An APB write to the session register completes in the cycle after ``rst_n`` falls, because PREADY is still a flop loaded high. The delayed reset then erases the session, software never writes it again, and every link request fails NOT_SENT.
     - medium
     - The readies are cleared as in S1, so only a transfer that completes at the edge where ``rst_n`` is first sampled low is lost, and the interface specification says it is discarded.
     - ``test_reset_ports.test_reset_around_the_fall`` on both builds
   * - S3
     - During a long reset RVALID, BVALID and the completer's AR, AW and W valids stay driven for up to three cycles, against the AXI rule that VALID is low in reset.
     - low
     - As in S1.
     - ``test_reset_ports.test_reset_long_mid_traffic`` on both builds, and the port monitor of every reset test
   * - S4
     - After a reset of the bridge build alone, local memory still answers requests issued before it, on AXI IDs that new requests use, and the answers are taken for the new requests.
     - medium
     - The interface specification requires local memory's AXI slave to be reset with the block.
     - ``test_reset_local.test_reset_with_local_memory``
   * - A1
     - The health manager's lookup answers are a second copy of its bank update. A strike that reaches the fail threshold in the cycle a claimed response clears the same destination would load FAILED into the answers while the bank stays healthy, so a head waiting for credit is discarded with NOT_SENT and a new request fails with DEST_FAILED for one cycle. Two strikes that only reach the threshold together would be missed the other way.
     - medium
     - The bank flops and the answer flops take their next state from one function with the same hits, and a bound assertion requires every answer to equal the bank's state of the destination shown a cycle before.
     - ``test_atl_health.test_lookup_one_update``, ``test_atl_health.test_lookup_every_change``, ``formal_health_gates``
   * - A2
     - A local token returned to the ingress when it is completed, rather than when its response has left on AXI, is handed out again while it still waits in its ID's list, and the new request overwrites its attributes.
     - medium
     - The reorder buffer returns a local token one cycle after the engine has returned its last R beat or its B response, and the credit checker counts a token as held until then.
     - ``test_atl_rob.test_two_local_returns``, ``test_credits``, and ``atl_credit_chk`` in every top-level test
   * - A3
     - The reorder buffer's proofs assumed appends against its own slot count and local free list, which the change removes. Without them the solver appends a token still in a list, or more beats than there are slots.
     - medium
     - The harness keeps its own credits, filled only from the return ports, and assumes appends against them. The buffer's checker judges appends against its own count of held tokens and reserved beats.
     - ``formal_rob_safety``, ``formal_rob_progress``
   * - A4
     - The credit checker's rule that an idle buffer leaves the ingress's counts full fires in the cycle after an allocation, while the append still sits in the buffer's input register.
     - low
     - The checker counts the buffer's tokens in flight from the append at its input port.
     - ``atl_credit_chk`` in every top-level test
   * - A5
     - A slot count sized by the tag count truncates its reset value when the slot count is a parameter of its own, for example 8 tags with 512 slots, and no read is ever allocated.
     - low
     - The count is sized from NUM_SLOTS.
     - ``make lint``, ``test_unit_ingress``
   * - A6
     - The lookup stage holds a lone request in a cycle in which every other stage is empty. If it were left out of the ingress's busy term, ``lp_req`` could rise at IDLE_CYCLES = 1 and the request would wait for a whole handshake.
     - low
     - The busy term covers every pipeline stage, the pre-head and the head.
     - ``test_power.test_power_single_requests_small_idle``
   * - A7
     - A request whose map stage fell in DRAINING and whose allocation falls in HEALTHY completed with DEST_FAILED from the earlier check, against a rule that judges at allocation only.
     - low
     - The map stage does not look up health. The interface specification judges a request in its allocation cycle only and gives the cycle counts at the ports.
     - ``test_fail_sweep.test_readmission_stream``, ``test_fail_sweep.test_fail_sweep_read``, ``test_fail_sweep.test_fail_sweep_write``
   * - A8
     - The interface specification said that requests are allocated in the order they arrive, while the ingress moves reads and staged writes into allocation by turns. A read can therefore be allocated after a write whose last W beat came later, and be judged against a later state of its destination. The storm test found it with a failure between a read whose AR was taken in cycle 6403 and writes whose last W beats were taken in cycles 6403 and 6404: the read got DEST_FAILED and the writes NOT_SENT.
     - low
     - The specification gives the merge. Reads keep their AR order and writes their AW order, the two queues take turns, and the order between a read and a write is free. AXI4 sets no order between the read and write channels, and the plan keeps a write out of the pipeline until its data is in, so no arrival order across the two can hold.
     - ``test_storm.test_storm`` on both builds, which checks each channel's own order against every failure, drain start and re-admission
   * - A9
     - The specification first said that the completer's local timeout runs until local memory's answer is taken, and that the completer takes at most eight write answers while VC 1 credit is withheld. A test with credit withheld found three differences: an answer that waits in the completer's input register can still time out, the timer marks no request while four status 3 answers wait, so a request past its timeout can still be answered with its data once credit is back, and 12 write answers are taken.
     - low
     - The specification describes the input registers, the answer queues and the send stage, bounds what the completer holds, and leaves the choice between status 3 and the local answer to whichever is queued first. The requirements ask only for a local timeout with error responses, and every request is still answered exactly once.
     - ``test_cpl_credit.test_cpl_credit_reads_held``, ``test_cpl_credit.test_cpl_credit_writes_held``, ``test_cpl_credit.test_cpl_credit_both_held``
   * - B1
     - A 64 B read is answered by a read response with len 0 and status OKAY in three beats. The receive side gave the matcher a beat count derived from the header, so the fit test compared the header with itself, the response was claimed and the reorder buffer's beat check failed. An error response in four beats completed the read with its error, and a write response in four beats completed the write.
     - high
     - Each receive queue frames the data-lane messages, counts their beats and passes a message of more than one beat on only with its real count, once its last beat is in. The matcher compares the real count with the request.
     - ``test_rsp_beats`` and ``test_rsp_beats_bridge``, ``test_unit_link`` (``test_rx_response_beats``, ``test_rx_idle_between_beats``)
   * - B2
     - An inbound write request with len 3 arrives in two beats. The completer took its beat count from len, so it sent AWLEN 3 to local memory and took the beats of the next message as write data.
     - high
     - The receive side compares a write request's real beats with len+1 and gives a misfit the unknown type, which the completer takes and drops whole.
     - ``test_rsp_beats_bridge.test_inbound_write_with_wrong_beats``, ``test_unit_link`` (``test_rx_inbound_write_beats``)
   * - B3
     - A 4-beat write arrives on the data lane with 5 VC 0 credits. After two of its beats the link layer sends three read requests on the header lane. The held write waits for its last two beats, the reads wait behind it, and no credit is left for the rest of the write, so VC 0 stops until reset.
     - high
     - The link layer takes the credits of every beat of a message when it starts it, as the block's own TX does, and the interface specification says so. The testbench's link model takes them that way.
     - ``test_bridge``, ``test_storm_bridge`` and ``test_ranges_bridge``, whose link model sends header-lane requests between the beats of writes
   * - B4
     - A message whose eop never comes, for example a 3-beat write without eop followed only by header-lane requests, holds VC 0 until reset, and a response without eop swallows the response behind it.
     - medium
     - None in the block. The link layer delivers every message it starts whole, and the block drops a broken message once its framing shows it.
     - Listed in the known-issues list
   * - B5
     - Synthesis of the bridge build timed the completer's header type through the verdict queue's read, the fit compare and the type select, 813 ps after the clock against 270 ps at the port.
     - medium
     - The verdict queue has an output register, and the VC 0 fit test is folded into the verdict as the message is written, so the header type comes from flops through one select.
     - ``make synth``, and the unit layouts of the link interface
