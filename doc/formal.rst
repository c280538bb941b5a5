Formal verification
===================

Outstanding-request table
-------------------------

We prove the tag lifecycle of the outstanding-request table (``atl_ort``) at 8 tags with SymbiYosys. The harness ``dv/formal/atl_ort_formal.sv`` builds the table with ``NUM_TAGS = 8`` and ``NUM_DEST = 4``, together with its free list, state banks, context RAM and log capture, and leaves every input free except for the rules that the neighbouring units keep. Responses from the matcher can carry any tag, generation, session and match flags, so stale, duplicate and malformed responses are all part of the proof. The abort lanes can name any tag with any kind, and software can change the session at any time. Reset can be asserted in any cycle.

The harness keeps a small shadow of each tag, written only from events seen at the table's ports:

.. list-table::
   :header-rows: 1

   * - Shadow bit
     - Set by
     - Cleared by
   * - on link
     - allocation
     - discard, claim, late response, drain release
   * - sent
     - send grant
     - allocation
   * - done
     - any completion (claim, abort lane, head abort), and reset
     - allocation
   * - returning
     - allocation
     - return done from the reorder buffer
   * - quarantined
     - abort of a tag that was sent (or is granted in the same cycle)
     - late response, drain release
   * - listed
     - release into the free list, and reset
     - allocation

It also records the generation handed out at each allocation. A tag is in use while it is on the link or returning.

Properties
~~~~~~~~~~

Every property is an immediate assertion in the harness, checked in each cycle out of reset. The same properties are written as concurrent SVA in ``rtl/checkers/atl_ort_formal_chk.sv``, which is bound to ``atl_ort`` so that they run in every simulation that includes the checker file list. In simulation the rules of the neighbouring units (listed under assumptions) are asserted as well, so a neighbour that breaks one is caught there.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``a_alloc_unused``, ``a_alloc_done``
     - A tag is never allocated while it is in use, and its previous request has completed.
   * - ``a_alloc_gen``
     - Allocation gives the tag its previous generation plus one.
   * - ``a_head_listed``, ``a_listed_unused``
     - The free-list head is always a listed tag, and no listed tag is in use.
   * - ``a_release_once``, ``a_release_distinct``
     - A tag enters the free list only when it is not already in it, and at most once per cycle.
   * - ``a_free_count``
     - The free list (release set, reset counter and FIFO) holds exactly the listed tags, so it holds each tag at most once and loses none.
   * - ``a_cpl_link_token``, ``a_cpl_distinct``, ``a_cpl_once``
     - Every completion names a link tag, no tag gets two completions in a cycle, and only an open request completes.
   * - ``a_leave_done``
     - A tag leaves the link only after its request has completed.
   * - ``a_live``
     - The live vector is exactly the set of open requests.
   * - ``a_claim_current``, ``a_late_current``
     - A response is claimed only for a sent, open request with the tag's current generation, the current session and a matching source. A late response is taken only for a quarantined tag with the same checks.
   * - ``a_quarantine``
     - The quarantine vector equals the shadow, so a tag enters quarantine only through an abort after it was sent and leaves it only through its late response or a drain release.
   * - ``a_claim_taken``, ``a_late_taken``, ``a_abort_taken``, ``a_head_abort_taken``, ``a_release_taken``
     - A matching response, an abort of an open request, a head abort and a drain release of a quarantined tag each take effect in the cycle they arrive.
   * - ``a_tx_grant``, ``a_tx_discard``
     - The TX head is granted only if it can launch (``req_send``), is not aborted and is still PENDING. An aborted or ABORTED_UNSENT head is discarded whether or not it can launch, so a head held up by credit still leaves.
   * - ``a_bounded``
     - Every request completes within 6 cycles of its allocation when the timer aborts it at that age (progress task only).

The harness also asserts a set of invariants (named ``l_*``) that tie the table's state to the shadow: link state, generation and return-busy bit per tag, the quarantine count, and the contents of the free-list FIFO including the RAM words between its pointers, the read in flight and the output stage. These are what make the proof inductive. The simulation checker repeats the first three of them.

Assumptions
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Assumption
     - Reason
   * - Reset in the first cycle (and in any later cycle)
     - Control state is reset, and nothing relies on initial values.
   * - Ingress allocates only when the free-list head is valid, and takes its tag and generation
     - This is the allocation rule of ``atl_alloc_if``.
   * - The TX stage presents only tags that were allocated and are neither granted nor discarded yet, in any order
     - The request queue holds exactly those tags. Leaving the order free covers more than the FIFO does. ``req_send`` is left free, as credit may come and go in any cycle.
   * - Abort lanes carry one of the three abort kinds
     - The fourth encoding is never sent by the timer.
   * - The reorder buffer returns a tag once per allocation, in a cycle after its completion
     - Completion state is in flops, so the return is at least one cycle later.
   * - The timer aborts each open request 6 cycles after allocation (progress task only)
     - This stands in for the timeout bound, which the timer provides. At most one tag reaches that age in a cycle, so the assumption can always be met.
   * - Clock gates pass the clock through (``dv/formal/atl_clock_gate_ungated.sv``)
     - Every register behind a gate in the table has its own enable, so the gate changes power only. The solver needs one global clock, and the gate proofs check the enables with the latch model under ``multiclock on`` instead (Clock gate enables).

Results
~~~~~~~

Both tasks are unbounded proofs by k-induction (``smtbmc`` with Bitwuzla, induction length 2). Their times are in the results table at the end of this page.

.. list-table::
   :header-rows: 1

   * - Task
     - Properties
   * - ``ort_safety``
     - all but ``a_bounded``
   * - ``ort_progress``
     - all, with the timer assumption

``abc pdr`` is not used here, because it has to find the free-list invariants by itself and leaves most properties undecided after several minutes.

In simulation, the checker ran with the table's unit tests at 8 and 64 tags under Verilator, and every test passed. The simulator in ``tools/`` elaborates the requester build with the checker bound.

Each property can fail. We applied one-line faults to copies of this RTL and ran ``ort_safety`` on each, and ``ort_progress`` as well for the last row. Every fault failed the proof in its induction step. We then ran the same task as a bounded check of 12 cycles (``mode bmc`` with ``smtbmc --keep-going``). Because that engine carries on past a failed property, it gives the first failing step of each property, as a run of that property alone would. The table gives this step, counted from 0 with reset in step 0, for the properties that each fault was aimed at. Some faults failed other properties at the same step or earlier as well, for example ``a_cpl_distinct`` at step 3 when an abort is accepted in any state but FREE.

.. list-table::
   :header-rows: 1

   * - Fault
     - Property that failed
     - Depth
   * - Generation left out of ``rsp_current``
     - ``a_claim_current``
     - 4
   * - Session compare inverted in ``rsp_current``
     - ``a_claim_taken``
     - 4
   * - Late verdict ignores the source
     - ``a_late_current``
     - 4
   * - Late verdict replaced by malformed
     - ``a_late_taken``
     - 4
   * - Return done releases a tag whose link is not FREE
     - ``a_release_distinct``, ``a_listed_unused``, ``a_release_once``, ``a_alloc_unused``, ``a_alloc_done``
     - 4, 5, 5, 10, 11
   * - Abort lanes ignore a same-cycle response
     - ``a_release_distinct``
     - 4
   * - Release set not cleared on push
     - ``a_free_count``, ``a_head_listed``
     - 6, 11
   * - Allocation reuses the old generation
     - ``a_alloc_gen``
     - 2
   * - Head token given the local-token bit
     - ``a_cpl_link_token``
     - 3
   * - Lane 1 ignores lane 0
     - ``a_cpl_distinct``
     - 3
   * - Abort accepted in any state but FREE
     - ``a_cpl_once``
     - 4
   * - Drain release accepted in any state but FREE
     - ``a_leave_done``
     - 3
   * - PENDING left out of the live vector
     - ``a_live``
     - 3
   * - Quarantine vector decodes ABORTED_UNSENT
     - ``a_quarantine``
     - 4
   * - Head abort never taken
     - ``a_head_abort_taken``, ``a_tx_discard``
     - 3, 3
   * - Grant given without ``req_send``
     - ``a_tx_grant``
     - 3
   * - Drain release never taken
     - ``a_release_taken``
     - 4
   * - PENDING tags cannot be aborted
     - ``a_abort_taken``, ``a_bounded``
     - 3, 9

What is not proved
~~~~~~~~~~~~~~~~~~

The proofs cover the table alone. The reorder buffer, the matcher, the timer and the ingress are replaced by the rules above, so the harness does not show that those units keep them. Their own checkers and tests cover that. The proofs are at 8 tags only, and the generation is 4 bits as in the full design. The ``a_bounded`` limit is a property of the table under the timer assumption, and says nothing about the real timeout (T to 1.25T), which the top-level tests measure. The context RAM contents, the error codes, strikes and log records are not checked here. The clock gates are replaced as described, and their enables are proved separately (see clock gate enables below).


Reorder buffer
--------------

The harness ``dv/formal/atl_rob_formal.sv`` builds ``atl_rob`` with 8 tags, 2-bit AXI IDs, 4 read-beat slots and 5-bit data (a 3-bit tag and a 2-bit beat number). Eight tags is the smallest size that has a local token (token 8), because the buffer has one local token per 8 tags. To keep the state small, link appends use tags 0 to 3 only, and appends use IDs 1 and 2 only. These two IDs sit in different groups of the two-level round-robin pick and ID 1 is not the first member of its group, so both levels of the pick are exercised. Four slots still hold a read of the longest length (4 beats). Appends, completions from all five sources, read beats and R and B ready are left free within the rules below. The priority of each source is fixed as in the block: the two abort lanes and the TX abort lane return their tokens with priority, the matcher and ingress without. Reset can be asserted in any cycle. ``port_en`` is a free input that must be low whenever reset is asserted, so it can also fall on its own without a reset behind it. In the progress task it equals the reset.

We do not copy the lists. The model gives every append the next sequence number of its ID and channel and counts the responses that AXI has finished on each ID and channel. The token that AXI must return next on an ID is then the live token of that ID whose number equals the count. The model also keeps, per token, whether it has completed, its error code, its length and the read beats that arrived. Every beat of a read carries its tag and beat number as data, so the data on R shows which token it came from.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``a_r_order``, ``a_b_order``
     - Every R beat and every B belongs to the oldest token of its ID and channel that has not been returned, and that token has completed. Since a token leaves the model when its last beat or its B is taken, this also gives exactly-once return.
   * - ``a_r_code``, ``a_b_code``
     - RUSER and BUSER carry the token's error code and RRESP and BRESP its AXI response.
   * - ``a_r_last``, ``a_r_data``
     - A read returns its length in beats with RLAST on the last, and each beat carries the data of that token and beat, or zero for a read that completed with an error.
   * - ``a_r_stable``, ``a_b_stable``
     - A response waiting for ready with ``port_en`` high holds its valid and payload.
   * - ``a_port_idle``
     - Neither R nor B is valid in a cycle after one with ``port_en`` low, in reset or not. The checker names it ``a_no_valid_port_off``.
   * - ``a_ret_owed``
     - Return-done to the table names a link token whose response AXI has taken, once.
   * - ``a_local_free``, ``a_rsv``
     - Every local token and every reserved read slot comes back to the ingress exactly once on the return ports, a local token one cycle after its response left and a slot two cycles after its beat (every task).
   * - ``a_rsv_return_released``, ``a_rsv_return_due``
     - A slot comes back exactly two cycles after an R beat of a link read was taken on AXI, and in no other cycle (every task).
   * - ``a_local_return_owed``
     - A returned local token exists and left AXI in the cycle before, and no token comes back on both lanes at once (every task).
   * - ``a_local_return_rd``, ``a_local_return_wr``
     - In the cycle after the last R beat (or the B) of a local token was taken, the read lane (or the write lane) returns that token (every task).
   * - ``a_rsv_capacity``, ``a_local_capacity``
     - The ingress never counts more free slots or local tokens than exist (every task).
   * - ``a_gap_r``, ``a_gap_b``
     - With R and B ready held high, R never goes more than 9 cycles in a row (B 7 cycles) without a transfer while the oldest token of some ID on that channel has completed (progress task only). In the checker the count stops while ready is low.
   * - ``a_ret_due``
     - Return-done follows the AXI return in the next cycle or the one after (progress task only).
   * - ``a_ready_head_done``
     - The ready bit of an ID is set only while the oldest token that the ID still owes on that channel has completed (safety task only).
   * - ``a_sure_done``
     - A walk candidate loaded from the ready queue or from the park register is done (safety task only).
   * - ``a_take_done``
     - Every token that an engine takes has completed in the model (safety task only).

The last three properties look inside the lists. An ID whose ready bit is set too early pushes its head into the ready queue before it is done. The walk loads a popped token as sure and never stops on it, so it waits on that token for good. The order properties see this only once a completed token of another ID has waited behind it, which is past the depth we can reach. The ready bit itself is wrong three cycles after the completion that set it, so ``a_ready_head_done`` finds such a fault early. It compares the ready set with the shadow's head, not with the lists' own pointers. Because of the output registers, a walk that takes a token before it is done does not reach the order properties within the safety depth, and ``a_take_done`` catches it at the take itself.

Each engine has one ready queue, and the arbiter moves IDs with aborted tokens into it first. Completions from the abort lanes carry priority, so ``a_r_order`` and ``a_b_order`` also cover the priority return.

The neighbour rules are assumptions here and assertions in the checker (``a_append_free``, ``a_append_reserve``, ``a_completion_rule``, ``a_beat_rule``). The checker accepts read beats in any order, and the harness sends them in order.

.. list-table::
   :header-rows: 1

   * - Assumption
     - Reason
   * - A tag is appended again only after the table has seen its return-done, and a local token only when the harness's own free bit for it is set
     - The table frees a tag after return-done. Ingress keeps a free bit per local token and sets it only from the buffer's return port, as the harness does.
   * - A link read reserves its beats only while the harness's own slot count, filled from the return port, covers them
     - This is the ingress rule, with the count that ingress keeps.
   * - A completion names a live token that has none yet, at most one source per token. Only the local source completes a token in the cycle of its append, and only a local token.
     - Ingress completes local errors at append. Link completions follow the request on the link.
   * - A link read completes without error only after all of its beats, and with an error only before any beat. Beats come in order.
     - The matcher writes the beats of a claimed response before its completion, and an abort has no data.
   * - Error codes are those of the specification, and AXI lengths are at most 4 beats
     - A local read of an unsupported burst returns up to 256 beats, which the proof depth cannot reach.

Credit returns
~~~~~~~~~~~~~~

The ingress keeps its own count of free read slots and a free bit per local token, and fills both only from the buffer's return ports. The harness keeps them in the same way, and beside them, from the shadow alone, the slots still owed (beats reserved and not yet taken on R, and beats taken in the last two cycles) and the local tokens whose response left AXI in the last cycle. A slot is due two cycles after its R beat was taken, because it passes through the slot free-list RAM first. A local token is due in the cycle after its last R beat or its B was taken, on the lane of its channel.

The first R beat of a link read is taken at step 13 at the earliest, so neither ``rob_safety`` (11 cycles) nor ``rob_progress`` (14 cycles) sees a slot come back. The task ``rob_returns`` checks the credit properties to 17 cycles. It builds the safety task's harness with link tags 0 and 1 only, and keeps reset, ``port_en`` and all five completion sources free. It leaves out the order, content and list properties. Both keep the task short. With 4 link tags, step 15 does not finish within 8 minutes. With the order properties, step 14 alone takes 116 s instead of 5 s, and step 15 does not finish within 7 minutes. The credit properties still lean on the order, because the shadow takes the token on R to be the one that the order says comes next, and ``rob_safety`` proves that order to 11 cycles only.

The task ``rob_reach`` runs the same harness to the same depth in cover mode (``smtbmc`` with Yices) and fails unless every cover below is reached. Depth 17 (steps 0 to 16) is the least that reaches them all.

.. list-table::
   :header-rows: 1

   * - Cover
     - Reached
     - Step
   * - ``c_local_return``
     - A local token comes back
     - 11
   * - ``c_local_reused``
     - A local token is appended again after a return
     - 12
   * - ``c_ret_done``
     - Return-done goes to the table
     - 12
   * - ``c_r_link_beat``
     - An R beat of a link read is taken on AXI
     - 13
   * - ``c_rsv_return``
     - A slot comes back
     - 15
   * - ``c_slot_reused``
     - A read reserves a slot that has come back (the slots reserved since reset pass 4)
     - 16

Each credit property can fail. We applied one-line faults to copies of ``atl_rob`` and ran ``rob_returns`` on each, all on this RTL. Where another property failed first, the copy was also run with the capacity properties alone. The step is the last cycle of the counterexample, counted from 0. With one local token the index plus one names a token that does not exist, so that fault was also run with the harness at 16 tags (two local tokens), where it names the other one. The unchanged RTL at 16 tags passes the same task to 14 cycles.

.. list-table::
   :header-rows: 1

   * - Fault
     - Property that failed
     - Step
   * - Slot returned from the first flop of the delay line, one cycle early
     - ``a_rsv_return_released``
     - 14
   * - ``RELEASE_DELAY`` set to 3, one cycle late
     - ``a_rsv_return_due``
     - 15
   * - Slot returned from both flops of the delay line, twice
     - ``a_rsv_return_released``, and ``a_rsv_capacity`` alone
     - 14, 16
   * - The read lane's return flop loads only on a done, so its token comes back again in every later cycle
     - ``a_local_return_owed``
     - 14
   * - The read lane's token also returned on the write lane, twice in one cycle
     - ``a_local_return_owed``, and ``a_local_capacity`` alone
     - 13, 14
   * - The read lane's index plus one
     - ``a_local_return_owed`` and ``a_local_return_rd``, at 8 and at 16 tags
     - 13

Completer
---------

The harness ``dv/formal/atl_completer_formal.sv`` builds ``atl_completer`` with 4 slots, 2 data chunks, 2 drain trackers, 1-bit AXI IDs and 8-bit data. Requests come from two sources (the AXI ID is the source's low bit) with 4 tags each, and can be reads, writes of up to 4 beats or drain markers, with a read or a marker between the beats of a write. The link's ready, the low-power block and every ready of local memory are free. ``port_en`` is free as well, as the registered reset makes it. It is assumed low whenever the unit is in reset, and every cycle with ``port_en`` low is assumed to have a unit reset in it or in one of the next two cycles. Local memory answers each ID in order per channel, a read with its length in beats and a write after its last W beat, and it holds a response until it is taken. A source reuses a tag only after its response has been sent, and a marker number only after its answer.

The local timer is replaced by ``dv/formal/atl_completer_timer_free.sv``, which lets any waiting slot time out in any cycle. The real timer fires a slot only 33 epochs after its request, which is far past the depth we can reach, and every slot it fires can also be fired by the replacement, so timeouts, late responses and their drops are all part of the proof.

The model keeps, per source and tag, whether a response is owed, and per slot the request it was given, whether its response was picked for transmit and whether local memory has answered it. Slots are needed because a source can reuse a tag after its timeout response while local memory still owes the old request. A marker records the requests of its source that were owed when it arrived. Slots are not seen at the ports, so the slot properties take the allocation and the transmit pick from inside the completer.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``a_rsp_owed``
     - A response goes to a request that is owed one, with the right type.
   * - ``a_answer_after``
     - A drain answer goes to an open marker of its source, and every request of that source that was owed when the marker arrived has had its response sent.
   * - ``a_rsp_answered``
     - A response other than a timeout is picked only after local memory has answered.
   * - ``a_slot_alloc``, ``a_slot_sent``
     - A slot is allocated only when its last request is finished, and its response is picked once.
   * - ``a_slot_open``, ``a_slot_free``
     - A slot stays busy until its response is picked and local memory has answered, and is freed only then. Since busy rises only at allocation, every slot is freed at most once per allocation.

Clock gate enables
------------------

The unit proofs replace ``atl_clock_gate`` with a wire, so a register behind a gate that is written while its enable is low would look correct there. The gate proofs check the enables on their own, with the latch model of the gate as in the gated bank proof below. Each proof builds one unit, or the module of it that holds the gated banks, at a size where every bank that keeps its own gate has at least two groups, and leaves every input free. Reset can be asserted in any cycle. The clock toggles on every solver step (``multiclock on``) and the inputs come from flops, so they change only at its rising edge.

For every entry of a bank the harness forms the condition under which the RTL writes that entry, reset included where the entry has one. Where it can, it builds this condition from the module's ports, for example ``link_we | gen_we | ret_set | ret_clear`` of a tag in the table state. Elsewhere it uses the unit's own per-entry strobes, which are named together in one block of each harness so that they are easy to re-point. The expected group of an entry is its index divided by the group size. One shared checker, ``dv/formal/atl_gate_check.sv``, then asserts ``a_write_gated``: in the half cycle after every rising edge, the gated clock of the group of every entry written at that edge is high. A write whose gate stayed shut is lost in the latch model, and shows here as a low group clock.

.. list-table::
   :header-rows: 1

   * - Task
     - Unit under proof
     - Banks checked
     - Size and groups
   * - ``ort_gates``
     - ``atl_ort_state``
     - link state, generation and return-busy bank
     - 8 tags, ``BANK_TAGS`` 4, two groups
   * - ``health_gates``
     - ``atl_health``
     - state, strikes, walk-busy and fail-pending bank, and the four lookup answers, each of which must equal the bank's state of the destination shown in the cycle before
     - 8 destinations, ``BANK_W`` 4, two groups
   * - ``timeout_gates``
     - ``atl_timeout``
     - walk flags
     - 16 tags and 4 destinations (8 flags), ``FLAG_GROUP_W`` 4, two groups
   * - ``rob_gates``
     - ``atl_rob`` and one ``atl_rob_list``
     - append attributes, completion codes, done and head flags, per-ID head, tail and priority counts, live flags, ready set
     - 8 tags and 9 tokens, ``TOKEN_BANK`` 4, three groups (the last holds the local token), and 4 IDs with ``ID_BANK`` 2, two groups. The live flags and the ready set have one gate each
   * - ``completer_gates``
     - ``atl_completer_slots``, ``atl_completer_lists`` and ``atl_completer_drain``
     - slot flags, slot sources, slot links, the ID lists of both channels, drain trackers
     - 4 slots in groups of 2, 4 IDs in groups of 2, 2 trackers with a gate each
   * - ``completer_timer_gates``
     - ``atl_completer_timer``
     - issue epochs
     - 4 slots, ``GROUP_SIZE`` 2, two groups

The group sizes are module parameters whose defaults give the full-size groups, so the proofs run the shipped RTL with smaller values. The lists inside ``atl_rob`` keep their ID bank of 32 at 4 IDs, so ``rob_gates`` builds one more list of its own with ``ID_BANK`` 2. Every task is an unbounded proof with ``abc pdr``, limited to 300 s. ``rob_gates`` maps the RAM models to flops first, because without that the trace of a failed proof cannot be written and the run ends in a tool error.

The R output queue and the R output register of the reorder buffer are in no gate proof. The queue is an ``atl_gated_bank`` with one group, which the gated bank proof covers, and the register slice runs its unit tests with the gates in place, which fail if a gate stays shut when a register must load.

Each proof can fail. ``make formal_gate_mutants`` applies every deliberate test bug of ``dv/formal/gate_mutants.tsv`` to its own copy of ``rtl/`` and ``dv/formal/`` and runs the row's proof on it. A row counts as caught only if the proof ends with a failed ``a_write_gated`` of the row's own check. A passing proof, a build or tool error, a time-out or a failure in another check counts as not caught, and the target fails unless every row is caught. The bugs below are deliberate, and none of them is in the RTL.

.. list-table::
   :header-rows: 1

   * - Row
     - Bank
     - Deliberate bug
     - Task
     - Failed check
   * - g01
     - table state
     - every bank's enable taken from the tags of bank 0
     - ``ort_gates``
     - ``u_state_check``, tag 4
   * - g02
     - destination health
     - every bank's enable taken from the hits of bank 0
     - ``health_gates``
     - ``u_dest_check``, destinations 4 and 7 (with ``a_lookup_current``)
   * - g03
     - timeout walk flags
     - every group's set term taken from the flags of group 0
     - ``timeout_gates``
     - ``u_flag_check``, flag 4
   * - g04
     - completer slot flags
     - allocation group index shifted one bit too few
     - ``completer_gates``
     - ``u_slot_check``, slot 1
   * - g05
     - completer ID lists
     - append group index shifted one bit too few
     - ``completer_gates``
     - ``u_id_check`` of the read channel, ID 1
   * - g06
     - drain trackers
     - every tracker's enable takes the open flag of tracker 0
     - ``completer_gates``
     - ``u_tracker_check``, tracker 1
   * - g07
     - completer slot sources and links
     - ``atl_gated_bank`` group range starts one entry late
     - ``completer_gates``
     - ``u_link_check`` and ``u_src_check``, slot 0
   * - g08
     - completer issue epochs
     - ``atl_gated_bank`` group range starts one entry late
     - ``completer_timer_gates``
     - ``u_stamp_check``, slot 0
   * - g09
     - reorder-buffer codes
     - every completion source takes the bank of source 0
     - ``rob_gates``
     - ``u_code_check``, token 0
   * - g10
     - reorder-buffer done and head flags
     - the walk candidate's bank taken from the parked token
     - ``rob_gates``
     - ``u_state_check``, token 0
   * - g11
     - reorder-buffer per-ID lists
     - ID bank index shifted one bit too few
     - ``rob_gates``
     - ``u_id_check``, ID 1
   * - g12
     - reorder-buffer append attributes
     - ``atl_gated_bank`` group range starts one entry late
     - ``rob_gates``
     - ``u_attr_check``, token 0

All twelve rows were caught in one ``make formal_gate_mutants MUTANT_JOBS=2`` run on this RTL, and the table gives the checks that failed in it. Every counterexample failed at step 2, the first rising edge, because the harness starts from any state. The check does not see the data, so it says nothing about an entry decode that writes the wrong entry of an open group. It also covers only the write conditions that the harness names. A new write path added to a bank must be added to its harness too, or a write through it with the gate shut would go unseen.

Gated flop bank
---------------

``atl_gated_bank`` holds the flop arrays that have one write port: the completer's slot sources, issue epochs and slot links, the reorder buffer's append attributes and local read lengths, and the timeout engine's tag information. Entries sit in groups of ``GROUP_SIZE``, each group behind one ``atl_clock_gate``, and the group enables are derived in one place from the write address, and from reset when ``RESET`` is set. Banks with several write ports or per-bit set and clear (table state, destination health, completer slot flags and lists, drain trackers, reorder-buffer codes, flags and lists, timeout walk flags) keep their own gates.

The harness ``dv/formal/atl_gated_bank_formal.sv`` drives three banks from one write port:

.. list-table::
   :header-rows: 1

   * - Bank
     - Entries
     - Group size
     - Reset
   * - ``u_reset_bank``
     - 8 of 3 bits
     - 2 (four groups)
     - yes, to 5
   * - ``u_store_bank``
     - 8 of 3 bits
     - 2 (four groups)
     - no
   * - ``u_odd_bank``
     - 7 of 3 bits
     - 3 (the last group holds one entry)
     - no

Unlike the unit proofs, this one keeps the latch model of ``atl_clock_gate`` and runs with ``multiclock on``. The clock toggles on every solver step and the inputs change only at its rising edge, as they would coming from flops. A write to a group whose gate stays closed is then lost, so a wrong enable shows in the contents as well as in the enable properties. The expected group of a write is the address divided by the group size, not the bank's range compare, and address 7 of the odd bank writes nothing.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``a_reset_group_en``, ``a_store_group_en``, ``a_odd_group_en``
     - The gate enable of each group is high exactly when one of its entries is written, and for the bank with reset also while reset is asserted.
   * - ``a_reset_write``, ``a_store_write``, ``a_odd_write``
     - After a write, the entry holds the written data.
   * - ``a_reset_hold``, ``a_store_hold``, ``a_odd_hold``
     - Every entry that is not written keeps its value, so no entry of another group changes.
   * - ``a_reset``
     - After a cycle in reset, every entry of the bank with reset holds its reset value.

The task ``gated_bank_gates`` is an unbounded proof with ``abc pdr``. We applied one-line faults to copies of this RTL and ran the task on each. Where the enable properties failed, we also ran the copy with all three of them removed from the harness, to see whether the gate model itself loses the write. The clock takes two solver steps per cycle, and the steps below count from 0. The enable properties are checked in every step from any start state, so a wrong enable fails them at step 0. The other steps are those of the trace that ``abc pdr`` returned, which need not be the shortest.

.. list-table::
   :header-rows: 1

   * - Fault
     - Result
   * - Group enable decodes the next group
     - ``a_reset_group_en``, ``a_store_group_en`` and ``a_odd_group_en`` failed at step 0. Without them, ``a_odd_write`` failed at step 3.
   * - Reset left out of the group enable
     - ``a_reset_group_en`` failed at step 0. Without the enable properties, ``a_reset`` failed at step 3.
   * - Every gate always open
     - ``a_reset_group_en``, ``a_store_group_en`` and ``a_odd_group_en`` failed at step 0. Without them the task passed, because an open gate writes only the addressed entry.
   * - Address range check left out (address 7 opens the last odd group)
     - ``a_odd_group_en`` failed at step 0. Without the enable properties the task passed, because address 7 writes no entry.
   * - A group's enable also covers the first entry of the next group
     - ``a_reset_group_en``, ``a_store_group_en`` and ``a_odd_group_en`` failed at step 0. Without them the task passed, because a spare enable changes no data.
   * - Entry decode compares the low address bit only
     - ``a_odd_hold`` failed at step 3

Results
-------

``make formal`` runs the fourteen tasks as separate make targets, so ``make -j2 formal`` runs two at a time, with ``rob_returns`` and ``rob_safety`` first and the others beside them. A bounded proof (``abc bmc3``) checks every property in every cycle from reset up to its depth and says nothing past it. The times are wall-clock times of one ``make -j2 formal`` run on this RTL, on a shared 8-core machine. The whole run took 174 s.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Depth
     - Result
     - Time
   * - ``ort_safety``
     - ``smtbmc`` Bitwuzla, k-induction
     - induction length 2
     - proved
     - 34 s
   * - ``ort_progress``
     - ``smtbmc`` Bitwuzla, k-induction
     - induction length 2
     - proved
     - 29 s
   * - ``rob_safety``
     - ``abc bmc3``
     - 11 cycles
     - no failure up to depth
     - 62 s
   * - ``rob_progress``
     - ``abc bmc3``
     - 14 cycles
     - no failure up to depth
     - 10 s
   * - ``rob_returns``
     - ``abc bmc3``
     - 17 cycles
     - no failure up to depth
     - 131 s
   * - ``rob_reach``
     - ``smtbmc`` Yices, cover
     - 17 cycles
     - every cover reached
     - 18 s
   * - ``completer_drain``
     - ``abc bmc3``
     - 10 cycles
     - no failure up to depth
     - 34 s
   * - ``gated_bank_gates``
     - ``abc pdr``
     - unbounded
     - proved
     - 5 s
   * - ``rob_gates``
     - ``abc pdr``
     - unbounded
     - proved
     - 5 s
   * - ``timeout_gates``
     - ``abc pdr``
     - unbounded
     - proved
     - 3 s
   * - ``health_gates``
     - ``abc pdr``
     - unbounded
     - proved
     - 2 s
   * - ``completer_gates``
     - ``abc pdr``
     - unbounded
     - proved
     - under 1 s
   * - ``completer_timer_gates``
     - ``abc pdr``
     - unbounded
     - proved
     - under 1 s
   * - ``ort_gates``
     - ``abc pdr``
     - unbounded
     - proved
     - under 1 s

The bounded depths keep ``make -j2 formal`` to a few minutes, because the time of a bounded step grows fast with its depth. In the run above, steps 9 and 10 of ``rob_safety`` took 13 s and 27 s, steps 15 and 16 of ``rob_returns`` 28 s and 88 s, and steps 8 and 9 of ``completer_drain`` 3 s and 27 s. The reorder-buffer tasks map the RAMs to flops and replace undefined bits by free values before ``abc``, because the AIGER writer refuses them. No array read of the reorder buffer can pass the end of its array.

``rob_safety`` is a bounded check, because an unbounded proof needs invariants that tie the next-pointer RAMs, the walk and park registers, the ready queues and both output queues to the shadow, and we have not written them. ``rob_progress`` is cheaper (its step 13 took 3 s in the run above), but it has not been run deeper than 14 cycles.

Each property of these tasks can fail. We applied one-line faults to copies of the RTL and ran the task on each, all on this RTL. The step is the last cycle of the counterexample, counted from 0.

.. list-table::
   :header-rows: 1

   * - Fault
     - Task
     - Result
   * - Drain tracker starts with an empty wait set
     - ``completer_drain``
     - ``a_answer_after`` failed at step 6
   * - Reset left out of the table's bank enable
     - ``ort_gates``
     - ``a_write_gated`` failed at step 2 for all eight tags
   * - The walk takes its candidate without checking done
     - ``rob_safety``
     - ``a_take_done`` failed at step 9
   * - A completion sets its ID ready without being at the head
     - ``rob_safety``
     - ``a_ready_head_done`` failed at step 6
   * - A completion sets its ID ready without being at the head
     - ``rob_progress``
     - ``a_gap_b`` failed at step 13
   * - Every token loaded by the walk is marked sure
     - ``rob_safety``
     - ``a_sure_done`` failed at step 9

In the head fault a completion behind the head of an ID pushes that head into the ready queue, and the walk waits on it for good. ``rob_safety`` sees the wrong ready bit three cycles after the completion, and ``rob_progress`` sees it when a completed write has waited more than 7 cycles behind the stuck walk. With ``a_ready_head_done``, ``a_sure_done`` and ``a_take_done`` left out, ``rob_safety`` passes to its depth on the head fault and on the walk fault alike, so within that depth only the list properties find them. The proofs found no fault in the RTL.

Limits
------

The reorder-buffer and completer tasks are bounded, so they show nothing about traces longer than their depth (11, 14, 17 and 10 cycles from reset). At those depths the reorder buffer returns its first responses on each channel and its first slot and local token, and a drain answer can already meet an owed request of its source (the fault above failed at step 6). A second walk along one ID is not reached by the order properties, and neither is a per-token bound on the wait for a response, so starvation of one ID by others is not covered. The ready-set property reaches further, because it fails as soon as a ready bit is set early. The reorder-buffer proofs use 4 link tags (2 in ``rob_returns``) and IDs 1 and 2 only, so the lists together never hold more than 5 tokens, and the third and fourth IDs of the arbiter are never ready. A slot or local token comes back exactly when it is due after its beat or response was taken on AXI, but that every reserved beat is eventually taken is not proved, so neither is that every slot is eventually freed. Within its depth ``rob_returns`` sees one slot come back and be reserved again, and one local token, not a long run of reuse. The data and attributes of the completer's responses are not checked beyond their type, tag and source. The unit proofs run at the sizes given above, where each gated unit has a single group, and the gate proofs check the group decode at two or three groups. They prove that a write never meets a shut gate, not that the right entry is written.

Simulation
----------

The properties of the gated bank are written as concurrent SVA in ``rtl/checkers/atl_gated_bank_chk.sv``, which is bound to every ``atl_gated_bank`` in both builds and in the unit testbenches that use it. There ``a_group_en``, ``a_write``, ``a_hold`` and ``a_reset`` each cover one property of the harness for every bank instance, at its own size.

With the checker bound, every target of ``make test`` passed in a CI run of this RTL and no assertion fired, because a fired assertion fails its target. The runs on this RTL in the table below bind it as well. We also ran ``make test_unit_gated_bank`` on copies of this RTL with three of the faults above. That testbench does not bind the checker, so we ran each copy a second time with the checker added to the testbench's file list. With the group enable decoding the next group, all 12 tests of the four configurations failed against the testbench's model, and ``a_group_en`` and ``a_write`` fired. With reset left out of the enable, the 6 tests of the two configurations with reset failed, and ``a_group_en`` and ``a_reset`` fired. With an entry decode that compares the low address bit only, the 6 tests at 4 entries per group failed and ``a_hold`` fired. The tests at 2 entries per group passed, because the group clock already selects between the two entries.

Every property above is also written as concurrent SVA in the unit's bound checker (``rtl/checkers/atl_rob_chk.sv``, ``rtl/checkers/atl_completer_chk.sv``) under the same name, with a model of the same kind at full size, and the reorder buffer's neighbour rules are asserted there. The completer checker finds the requests that a marker waits for by arrival order rather than by a snapshot, and the ``a_slot_*`` properties use the completer's own allocation and transmit pick as their events. The checkers are bound in the unit testbenches and in both top-level builds.

The table below lists the runs on this RTL of the targets that bind these checkers. No assertion fired in any of them.

.. list-table::
   :header-rows: 1

   * - Target
     - Simulator
     - Tests passed
   * - ``make test_unit_rob``
     - project simulator (``tools/``)
     - 40 of 40
   * - ``make test_unit_rob SIM=verilator``
     - Verilator
     - 40 of 40
   * - ``make test_unit_completer``
     - project simulator
     - 13 of 13
   * - ``make test_unit_completer SIM=verilator``
     - Verilator
     - 13 of 13
   * - ``make test_bridge``
     - project simulator
     - 7 of 7
   * - ``make test_bridge SIM=verilator``
     - Verilator
     - 7 of 7

The requester build binds the reorder-buffer checker as well, and its top-level targets passed with it in a CI run of this RTL.

In the checker the credit properties (``a_rsv``, ``a_local_free``, ``a_rsv_capacity``, ``a_local_capacity``) take the R beats and responses from AXI and keep the counts from the return ports, as the harness does, and not from the buffer's own release and done strobes. The slot delay is fixed at 2 there, so a change of ``RELEASE_DELAY`` in the buffer fires them. ``a_rsv_return_due`` and the lane properties ``a_local_return_rd`` and ``a_local_return_wr`` start from the buffer's release and done strobes instead. We ran ``make test_unit_rob`` on two faulty copies of this RTL. With ``RELEASE_DELAY`` set to 3, all 40 tests passed in the bench's own model, but ``a_rsv`` fired and the target failed. With the slot returned from the first flop of the delay line, the bench's model failed 31 of the 40 tests, each at a slot that came back one cycle after its beat, and the checker printed no failure in that run.

The gap bounds are 9 cycles for R and 7 for B, in the harness and in the checker alike. The R bound is two cycles longer, because a read needs two more cycles through the beat stages and the output queue. With the walk fault above applied to a copy, the bench's model failed 24 of the 40 unit tests, and the checker fired in every failed test and in no other (``a_take_done`` in 20 of them). With the head fault applied to a copy, ``make test_unit_rob SIM=verilator`` failed its first test when ``a_ready_head_done`` fired at 39 ns. Verilator stops at the first failed assertion, so the other 39 tests did not run and count as failed.

Running
-------

``make formal`` runs every task and fails if any is not proved, including an undecided or timed-out one. ``make formal_<task>`` runs one. Logs and traces are placed in ``build/formal``.
