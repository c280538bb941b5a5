Formal verification of the tag lifecycle
========================================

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
----------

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
   * - ``a_bounded``
     - Every request completes within 6 cycles of its allocation when the timer aborts it at that age (progress task only).

The harness also asserts a set of invariants (named ``l_*``) that tie the table's state to the shadow: link state, generation and return-busy bit per tag, the quarantine count, and the contents of the free-list FIFO including the RAM words between its pointers, the read in flight and the output stage. These are what make the proof inductive. The simulation checker repeats the first three of them.

Assumptions
-----------

.. list-table::
   :header-rows: 1

   * - Assumption
     - Reason
   * - Reset in the first cycle (and in any later cycle)
     - Control state is reset, and nothing relies on initial values.
   * - Ingress allocates only when the free-list head is valid, and takes its tag and generation
     - This is the allocation rule of ``atl_alloc_if``.
   * - The TX stage presents only tags that were allocated and are neither granted nor discarded yet, in any order
     - The request queue holds exactly those tags. Leaving the order free covers more than the FIFO does.
   * - Abort lanes carry one of the three abort kinds
     - The fourth encoding is never sent by the timer.
   * - The reorder buffer returns a tag once per allocation, in a cycle after its completion
     - Completion state is in flops, so the return is at least one cycle later.
   * - The timer aborts each open request 6 cycles after allocation (progress task only)
     - This stands in for the timeout bound, which the timer provides. At most one tag reaches that age in a cycle, so the assumption can always be met.
   * - Clock gates pass the clock through (``dv/formal/atl_clock_gate_ungated.sv``)
     - Every register behind a gate in the table has its own enable, so the gate changes power only. The solver needs one global clock, and the latch model under ``multiclock on`` did not finish in 15 minutes.

Results
-------

Both tasks are unbounded proofs by k-induction (``smtbmc`` with Bitwuzla, induction length 2). The times below are wall-clock times on 2 cores.

.. list-table::
   :header-rows: 1

   * - Task
     - Properties
     - Result
     - Time
   * - ``safety``
     - all but ``a_bounded``
     - proved
     - 2.5 min
   * - ``progress``
     - all, with the timer assumption
     - proved
     - 2 min

We tried ``abc pdr`` first. It left most properties undecided after several minutes, because it has to find the free-list invariants by itself.

In simulation, the checker ran with the table's unit tests at 8 and 64 tags under Verilator, and every test passed. The simulator in ``tools/`` elaborates the requester build with the checker bound.

Each property can fail. We applied one-line faults to a copy of the RTL and ran a bounded check of up to 12 cycles, with the property alone where another one failed first. Every property below failed at the trace depth shown.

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
     - ``a_alloc_unused``, ``a_alloc_done``, ``a_listed_unused``, ``a_release_once``
     - 10, 11, 5, 5
   * - Abort lanes no longer see a same-cycle response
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
   * - Lane 1 no longer sees lane 0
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
     - ``a_head_abort_taken``
     - 3
   * - Drain release never taken
     - ``a_release_taken``
     - 4
   * - PENDING tags cannot be aborted
     - ``a_abort_taken``, ``a_bounded``
     - 3, 9

What is not proved
------------------

The proofs cover the table alone. The reorder buffer, the matcher, the timer and the ingress are replaced by the rules above, so the harness does not show that those units keep them. Their own checkers and tests cover that. The proofs are at 8 tags only, and the generation is 4 bits as in the full design. The ``a_bounded`` limit is a property of the table under the timer assumption, and says nothing about the real timeout (T to 1.25T), which the top-level tests measure. The context RAM contents, the error codes, strikes and log records are not checked here. The clock gates are replaced as described, so a fault in a gate enable would not be found.

Running
-------

``make formal`` runs both tasks and fails if either is not proved. Logs and traces are placed in ``build/formal``.
