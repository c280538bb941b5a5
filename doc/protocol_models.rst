Protocol models
===============

The tag lifecycle is the part of Ashtabula-TL where a slip corrupts data or hangs an AXI ID, so we model-checked it in Murphi before writing atl_ort and atl_rob. There are two models in ``dv/murphi``. The message model follows requests, responses, drain markers and their answers between the requester and one remote node, with every step atomic. The pipeline model follows the ingress's allocation stage and TX head, atl_ort and atl_rob cycle by cycle, with the registers and RAM latencies of the design description, so that it catches the races that only exist because a stage reads state that another stage writes later. Both are checked with rumur, and ``make model`` runs them outside CI.

Each model has a few ``FIX_`` constants. Each one selects a rule that the models showed to be needed, or a bypass that the RTL needs. With every flag true the model passes. ``make model`` also builds one copy per flag with that flag false and requires the checker to find the counterexample, so every check below is known to be able to fail.

Message model
-------------

The requester has a tag table with the five link states of the design description (section Tags, tokens and generations), a return state per token, a FIFO free list, local tokens for requests that complete inside the block, the in-order request queue and the allocation stage, and one list per AXI ID for return order. Requests travel on VC 0 and responses on VC 1, each in order. The completer takes requests into a small set of slots and answers them in order per channel (reads and writes separately), late if it likes. It can also send one response twice and stop answering one request altogether. Timeouts are aborts of any PENDING or OUTSTANDING tag at any time. A destination can fail, which starts an abort walk, and software can then start a drain. The drain marker goes through the request queue, the completer answers it as the design description states (section Completer), and the answer starts a release walk. A drain can also time out. A reset clears the block but not the link or the completer, and software then writes a session value.

A message that the receiving state does not expect is an error, except where the design drops and counts it: a response that matches no OUTSTANDING or QUARANTINED tag, and a drain answer that matches no drain in flight.

The checks are:

* every accepted request is completed exactly once and returned exactly once, in order within its ID,
* a claimed response belongs to the request that holds the tag (each message carries the request's identity as a ghost field that the design never reads),
* a late response releases only the tag of its own request,
* the release walk takes a tag out of quarantine only if no request or response of that tag's request is still in the link or the completer,
* every token that is busy and not done belongs to a PENDING or OUTSTANDING tag, so something will still complete it,
* the free list holds exactly the idle tags,
* no deadlock: the model has no cycles, because requests, failures, drains, resets, duplicates and silent requests each have a budget and every other step moves a tag or a message forward. Every run therefore ends, and rumur reports any final state in which a request is still open, since only then is no rule enabled (``--deadlock-detection stuck``). With the owner check taken out, case M1 below shows up as such a deadlock.

Pipeline model
--------------

One rule is one clock cycle. Its inputs are a request in S3 (a read or a write, and its destination), a response at the matcher, an environment event (an entry becoming due, a failure of destination 0, the start of its drain, or its drain answer), TX credit, R ready and whether the abort lanes are free this cycle. The lanes may idle because, in the full design, other tags' bits can sit ahead in the expired map.

The model starts at the ingress's lookup stage S3, which is not a register here. Its request is the input of the cycle in which S4 takes it. This also covers a real S3 that holds its request while S4 waits, because S3 only drives a lookup whose answer is loaded again at every edge. S4 holds one request and judges it in every cycle against its destination's state in that cycle. If the destination is FAILED or DRAINING, the request completes locally with DEST_FAILED once a local token is free. Otherwise it takes a link tag if one is free and, for a read, the ingress's read slot count is not zero. If no tag is free and every tag is QUARANTINED, it completes locally with TAGS_QUARANTINED, and in any other case it waits. Requests go to destination 0, which can fail, and in some runs also to destination 1, which stays HEALTHY. The second destination is there so that two requests in a row can need different lookup answers.

The health manager's four lookup ports are registers. At every edge, each one loads the state that its destination field held in that cycle, after that cycle's change (a failure, a drain start or a re-admission). S4 uses the S3 port's answer in the cycle after it loaded and its own port's answer while it waits. A link request goes into the request queue, and the pre-head register P can take it from there in the next cycle. P loads when it is empty or moves into the head register H, and H loads when it is empty or leaves. The head's FAILED check uses the P port's answer in the cycle after H loaded and the H port's answer after that. The destination fields of S4, P and H are data flops without reset. A failure starts the abort walk. The drain can start once that walk and its done pulse are over, and its answer, which comes only when no response of destination 0 is left at the remote node, starts the release walk. The done pulse of the release walk makes the destination HEALTHY again. A walk matches a tag by the destination in the tag's context, so the model takes it that the write register's bypasses cover a timer entry's destination field as they cover its age.

The ingress keeps the read slot count and the local token bitmap, and the reorder buffer sends its returns from flops. A link read takes one slot, because every read is one beat here. The ROB returns the slot through a delay line of ``RELEASE_DELAY`` flops that starts on the read's accepted beat. A local completion takes the lowest free local token, and the ROB returns the token from the R or B return flop in the cycle after its response was accepted on AXI. When a return and an allocation fall in the same cycle, the ingress counts both.

In one cycle atl_ort judges every event against its registered state: allocation, the sent grant, response claim, late release, the aborts and drain releases from the read and write lanes, TX discard and return done, with the priorities that the design description gives (section Tags, tokens and generations). The matcher holds the response data one stage, so a claim writes done one cycle later. Aborts and local completions write done in their own cycle. A tag that becomes idle goes into the release queue, which writes one tag per cycle into the free list.

The timeout engine follows atl_timeout stage by stage. Allocation fills the write register, and the timer RAM is written from it in the next cycle. The sweep reads one entry per cycle while a tag is live or a walk is waiting or in its pass, and the RAM returns the old entry if that entry is written in the read cycle. The next cycle judges the entry against the tag state of that cycle. An entry written in the read cycle comes from a forward register instead, and one allocated in the read cycle is merged from the write register. The result goes into the mark register, and a cycle later into the expired map or the walk map, which keep only tags that are still live (quarantined, for a release walk). Each lane offers one map bit of its kind per cycle into its lane register, and the event reaches atl_ort only if its tag is still in the marked state. A walk joins the pass at entry 0, leaves it after the last entry, and is done once its map is empty and the mark register holds none of its marks. The done pulse reaches the health manager a cycle later.

A timer entry is either due or not, and the environment makes the entry of a live request due at any time after it is written. The RAM keeps the entry of a tag that is no longer live, and we take that entry as due, because its 6-bit age wraps and it looks due for half of every 64 epochs. A new request is therefore always judged against a due entry unless the write register's bypasses hide it.

Each channel has the ID's head and tail pointers, the next-pointer RAM (one read and one write port, the read registered and returning old data on a same-cycle write), the done and error flops, a ready queue and a priority ready queue, and the return engine. The engine walks the list: on the accepted beat of its token, the next-pointer RAM output becomes the head and the engine's next token, and done is checked on that registered token in the next cycle. Done-while-head and head-while-done are evaluated in one place with the cycle's done writes forwarded. The RTL has one ready queue per engine instead, into which the arbiter moves IDs with aborted tokens first (design description, section Reorder buffer). With one ID per channel, as here, at most one ID waits to be returned at a time, so the two give the same order.

A tag is sent again only once the response of its previous request has arrived, so the generation never decides a claim in this model. We therefore keep a single generation value and check instead that a response at the remote node always belongs to an OUTSTANDING or QUARANTINED tag.

The checks are: no token is completed twice, no token is pushed twice or both pushed and walked, returns follow allocation order per channel, the engine only returns the head of its list, every busy token that is not done has a live tag or a claim in the matcher stage, every done head is owned by a ready queue or the engine, a timeout abort that succeeds hits a request whose own entry is due and a walk abort one whose destination has failed, and no tag is sent again while a response of its previous request is still with the remote node.

The ingress has checks of its own. A request whose destination is FAILED or DRAINING in its allocation cycle completes with DEST_FAILED and gets no tag. A request whose destination is HEALTHY in that cycle never completes with DEST_FAILED. No request is sent in a cycle in which its destination is FAILED or DRAINING. The ingress never offers a local token that the ROB still holds, its read slot count never exceeds the slots that the ROB has not reserved, and both are full whenever the ROB holds no token and no return is on its way.

``FIX_WRITE_FORWARD`` and ``FIX_WRITE_MERGE`` each take out one of the two bypasses around the write register. Without either one, the checker finds a new request aborted because its tag's previous entry was judged in its place. The timeout unit test ``test_allocation_around_read`` covers both cycles in simulation. ``FIX_CLEAR_MARK`` takes out the live filter of the two maps, which is how the RTL makes the clear of case P2 win over a mark.

``FIX_LOOKUP_FORWARD`` takes the same-cycle change out of the lookup answers, so every answer is a cycle old. The checker finds a read to destination 0 that enters S4 in the cycle in which the destination fails. In the next cycle, the first in which the destination is FAILED, the read still sees HEALTHY and gets a tag.

``FIX_FRESH_SELECT`` makes S4 use its own port's answer in its first cycle as well. That answer belongs to whatever destination S4 held in the cycle before. In the checker's trace, the first read after reset goes to destination 0 and enters S4 in the cycle in which destination 0 fails. S4's destination field still holds its power-up value (destination 1 in the model), so the read is judged HEALTHY and gets a tag. A read to destination 0 right behind a request to destination 1 goes wrong the same way.

``FIX_HEAD_FRESH`` is the same fault at the head. A read to destination 0 moves into H in the cycle in which the destination fails. The next cycle uses the H port's answer, which is for the destination that H's field held before (its power-up value in the checker's trace, so HEALTHY), and the read is sent while its destination is FAILED.

``FIX_RETURN_AND_ALLOC`` lets an allocation's update of a count win over a return in the same cycle. The checker finds a read allocated in the cycle in which an earlier read's slot comes back, and once everything is idle the ingress counts one slot fewer than the ROB has free.

The return flops have no flag, because we found no hazard in their timing. Outside ``make model`` we also ran the pipeline and pipeline_credits configurations with every return taken in the cycle in which the ROB frees the token or slot, and both passed, so the flops are there for timing only. A local token returned one cycle after its completion is written, instead of after its response was accepted on AXI, fails at once, because the ingress then offers a token that is still in its ID list.

Sizes and results
-----------------

In the message model, generations are counted modulo 2, so a tag's generation wraps on its second allocation. The table gives the runs of ``make model`` that must pass, with the numbers of one run of the whole target on every hardware thread of an 8-core machine that other jobs shared. That run took 12.8 minutes including the counterexample runs, and every run ended as expected.

.. list-table::
   :header-rows: 1

   * - Run
     - Size
     - States
     - Time
   * - messages
     - 2 tags, 2 local tokens, 1 ID, 1 destination, 4 AXI requests, 1 failure, 2 drains, 1 duplicate, 1 silent request, no reset
     - 2,627,767
     - 13 s
   * - messages_two_ids
     - as above with 2 IDs and 3 requests
     - 5,655,479
     - 35 s
   * - messages_sessions
     - 3 requests, 2 resets, 2 session values, 1 drain, no duplicate or silent request
     - 1,636,176
     - 10 s
   * - pipeline
     - 2 tags, 1 local token, 2 read slots returned one cycle late, 1 ID, 1 destination, reads only, every input sequence
     - 504,582
     - 54 s
   * - pipeline_dests
     - as above with a second destination that stays HEALTHY, and no timeouts
     - 502,779
     - 56 s
   * - pipeline_credits
     - 2 local tokens, 2 read slots returned two cycles late, 2 destinations, no timeouts and no drains
     - 387,172
     - 54 s
   * - pipeline_writes
     - reads and writes, both lanes and both engines, first 15 cycles after reset, one thread
     - 395,747
     - 181 s
   * - pipeline_credits_writes
     - 2 local tokens, 2 read slots returned two cycles late, 1 destination, reads and writes, no timeouts and no drains, first 14 cycles after reset, one thread
     - 271,769
     - 96 s

What the models leave out:

* More than one destination, and a third tag. A second destination at three requests ran for four minutes without finishing, and a third tag at four requests for two and a half, so we stopped both. The source-node check and drains of one destination while another is busy are left to simulation.
* Resets together with four requests, duplicates and silent requests. One reset at four requests ran past five minutes. The reset run keeps the rest.
* In the pipeline model, the full state space with writes. With reads and writes together the state space does not finish within five minutes, so that run is limited to 15 cycles. It runs on one thread, because rumur's threads do not search breadth first, and with several of them a bounded run skips states that a thread first reaches on a longer path. The write engine is the read engine's logic on its own list, and the full runs cover that logic on reads.
* In the pipeline model, timeouts together with a second destination or with two local tokens. Each of these ran for ten minutes on one thread without finishing, so the runs with two destinations or two local tokens have no timeouts. The main run has one destination and one local token, so an allocation never meets a local token's return there, and its read slots come back one cycle late, so S4 never waits for a slot. The credits runs leave out drains as well, to stay well inside five minutes, and only the bounded one has writes, which is where two local tokens come back in the same cycle on the R and B lanes.
* In the pipeline model, the ingress stalls other than tags, local tokens and read slots (request queue space, the power handshake), the drain marker in the request queue, and reads longer than one beat.
* In the pipeline model, the AR queue, the write staging queue and the pick between them. The request in S3 is a free input in every cycle, so the runs with writes take every order of reads and writes that the pick can give, up to their bound.
* More than one ID per channel, so the priority ready queue never has to choose between IDs, and data beats (every token returns in one beat).
* In the timeout engine, more than one entry per timer word, the epoch counters themselves, and more than one walk at a time. A walk request reaches the walk slot at once, without the request flags and the health manager's registers, and the health manager turns the destination HEALTHY in the cycle of the done pulse.
* Strikes, the SUSPECT state, credits counted in beats, the power handshake and APB. Without strikes, at most one change of state reaches the lookups in a cycle, so the order in which the forwarding applies the control port and the two strike ports is not checked.

Rules the models settled
------------------------

We had to decide the following to write the models.

* Allocation waits while any tag in use is not QUARANTINED, and that includes a tag whose response was claimed but whose token has not yet been returned, and an ABORTED_UNSENT tag still in the request queue. Only when every tag in use is QUARANTINED does a request complete locally with TAGS_QUARANTINED.
* A drain answer carries the marker number and the session, and it is accepted only while its destination is DRAINING with that marker in flight. Any other drain answer is dropped and counted, for example one that arrives after its drain timed out.
* A drain that times out sends the destination back to FAILED and starts a new abort walk, because an entry can reach the destination between the first walk and the drain.
* The completer answers a marker once as many responses as it had open requests at the marker's arrival have gone out. With the allocation fix below, no request behind the marker can reach the completer, so those responses are exactly those of the earlier requests, which is the rule of the design description (section Completer).
* A duplicate response must reach the requester before its tag has been allocated again as many times as the generation has values (16 with four bits). No generation width can catch a duplicate held longer, so this is a requirement on the link and the remote node, and the message model holds back the allocation that would break it. Without that, the model delivers a duplicate to a later request (case M5 below).
* In the pipeline, the matcher writes done one cycle after its claim, and aborts and local completions write done in the cycle atl_ort accepts them.
* When the sweep marks an entry in the same cycle as the tag's response is claimed, the clear wins (see case P2).
* The engine takes its walked token ahead of both ready queues, and serves the priority queue before the normal one when it starts anew.
* The release queue writes the lowest released tag first.

Counterexamples and fixes
-------------------------

Each counterexample below gives the stimulus, what the specification expects, and what the design did without the fix. The test that covers each one in simulation is named in the design review record: M1 to M5 are top-level tests, and P3 to P5, which need exact cycle alignment inside the reorder buffer, are unit tests of ``atl_rob``.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
     - Seen before the fix
     - Fix
   * - M1, P1
     - A request is allocated and waits PENDING (no session or no credit). Its destination is forced FAILED before the abort walk reaches the entry, and the request queue head is then discarded.
     - The request completes with SLVERR NOT_SENT.
     - TX frees the tag without a completion. The token is never done and its ID hangs.
     - TX discards only ABORTED_UNSENT heads. For a PENDING head to a FAILED destination, atl_ort applies the abort first, with its NOT_SENT completion, and TX then discards it.
   * - M2
     - A request to destination D passes the health check. D fails and its abort walk finishes before the request is allocated. Software starts the drain, and the request is allocated behind the marker and sent after it. It times out and is quarantined. The completer answers the marker before it answers the request.
     - The tag stays QUARANTINED until the request's response arrives.
     - The drain answer starts the release walk, which frees the tag while its response is still to come, so the late response can meet a new request on that tag.
     - Allocation judges the request against its destination's health in its own cycle, and a request to a FAILED or DRAINING destination completes locally with DEST_FAILED.
   * - M3
     - A read is sent under session 1 and answered, and the block is reset before the response arrives. Software writes session 0, and a new read gets the same tag and generation, is sent and times out. The old response then arrives.
     - The old response is dropped as stale, and the tag stays QUARANTINED.
     - The old response matches the generation and source of the QUARANTINED tag and releases it.
     - A late response must also match the session.
   * - M4
     - A write is sent under session 1, and the completer answers it only much later. Two resets follow, with session 0 in between, and software writes session 1 again. A new read gets the same tag and generation and is sent. The old response then arrives.
     - The old response is dropped as stale.
     - The old write's response completes the new read.
     - A session value is reused only after every destination used under it has answered a drain marker.
   * - M5
     - A request times out, and its late response arrives twice. Before the copy arrives, the tag is allocated twice more (the first of these is aborted before it is sent) and the second is sent.
     - The copy is dropped as a duplicate.
     - The copy completes the new request, because its generation has wrapped.
     - None in the design. A duplicate may not lag its tag by that many allocations (see above).
   * - P2
     - A read is OUTSTANDING and its timer entry is due. In the cycle the sweep judges it, the read's response is claimed. The tag is returned, freed and allocated to a new read, and only then does the read lane emit the old mark.
     - The new read completes on its response, or times out only after T.
     - The lane aborts the new read at once (NOT_SENT or READ_TIMEOUT).
     - Timeout and walk marks are cleared when the response is claimed or the tag leaves PENDING and OUTSTANDING, and the clear wins over a mark in the same cycle.
   * - P3
     - Read A on ID 0 is done and the engine starts it. In the same cycle read B on ID 0 is appended behind A, and A's beat is accepted in the next cycle.
     - B is returned after A.
     - The engine's next-pointer RAM read of A returns the value from before B's write, and the head moves to a stale pointer.
     - A next-pointer write to the address that the engine reads in the same cycle is forwarded to the RAM output register.
   * - P4
     - The engine returns the last token of ID 0 (the beat is accepted) in the cycle that a new token is appended to ID 0.
     - The new token becomes the head and is returned.
     - The pop empties the list and the append writes only the old tail's next pointer, so the new token is lost and its ID hangs.
     - When the last token pops in the cycle of an append to the same list, the appended token becomes the head.
   * - P5
     - Read A on ID 0 is being returned and read B behind it is already done (a local completion). A's beat is accepted.
     - B is returned once.
     - Head-while-done pushes B to the ready queue and the walk also takes B, so B is returned twice.
     - Head-while-done is not evaluated for a head that the engine's walk moved to, because the walk checks it in the next cycle. A walked token found not done is left to done-while-head.

Second-review cases
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - TX discards a PENDING request to a FAILED destination without completing it
     - Shown by both models (M1, P1). Fixed as suggested.
   * - Stale bit in the expired map aborts a reallocated request
     - Shown by the pipeline model (P2). Fixed as suggested, with the clear winning over a same-cycle mark.
   * - Response from before two resets is delivered to a new request, and QUARANTINED release ignores the session
     - Shown by the message model (M4 and M3). M3 needs only one reset. Both parts of the suggested fix are needed, and with them the reset run passes.
   * - Request that passed the health check before its destination failed is allocated after the drain marker
     - Shown by the message model (M2). Fixed as suggested. The model shows it in a simpler form than the review: the answer does not have to come early, because the marker does not cover a request sent behind it at all.

Running the models
------------------

``make model`` runs ``dv/murphi/run.sh``, which writes the generated C, the verifiers and their logs to ``build/model`` (set ``MODEL_BUILD`` to change it). It needs rumur and a C compiler. The verifiers are compiled with ``-O2 -mcx16`` and use every hardware thread, or ``MODEL_THREADS`` threads if it is set. A bounded run always uses one. A run that takes more than five minutes (``MODEL_LIMIT``, in seconds) counts as a failure. The script prints one line per run and exits non-zero if any run failed. A counterexample trace is at the end of that run's log.
