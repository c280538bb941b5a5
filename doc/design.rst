Ashtabula-TL design description
===============================

Ashtabula-TL turns AXI4 reads and writes into request messages for the link layer and turns the link's response messages back into AXI responses. Every link request holds one of 512 tags from allocation until its response or its abort has been returned on AXI. A tag whose request was aborted after it was sent stays in quarantine until its late response arrives or its destination has drained, so a late response can never be taken for the answer to a later request. This page explains how the units do that. What is seen at the ports and registers is in the interface specification.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Request ingress
     - ``atl_ingress``
     - AXI4 slave, checks, address map, class table, fast fail, tag and token allocation, write data buffer, request queue and TX stage
   * - Outstanding-request table
     - ``atl_ort``
     - Link state and generation per tag, context RAM, free list and quarantine, and the only place where tag state changes
   * - Response matcher
     - ``atl_rsp_match``
     - VC 1 decode, the verdict from the table, drop and count of stale, duplicate and malformed responses
   * - Reorder buffer
     - ``atl_rob``
     - Per-ID order lists, completion state, read data storage, R and B return
   * - Timeout engine
     - ``atl_timeout``
     - Timebase and class epochs, timer RAM, the sweep, the two abort lanes, destination walks
   * - Health manager
     - ``atl_health``
     - State and strikes per destination, failure, drain markers and answers
   * - Link interface
     - ``atl_link``
     - TX lanes and credits, RX queues and credit return, ``tl_ready``, low-power handshake
   * - Registers
     - ``atl_regs``
     - APB4 slave, configuration, counters, error log, interrupt
   * - Completer
     - ``atl_completer``
     - Bridge build only: inbound requests onto the AXI4 master, local timeout, drain answers

``atl_core`` holds every unit but the completer, and the two tops (``atl_requester_top`` and ``atl_bridge_top``) put flat ports around it. The units talk through SystemVerilog interfaces with modports. The shared pieces are the package ``atl_pkg`` (widths, a named width for every header field, the header layout, enums, error codes), the RAM wrappers ``atl_ram_1r1w`` and ``atl_ram_1p``, ``atl_clock_gate``, the reset register ``atl_reset``, the FIFOs and three small building blocks:

* ``atl_reg_slice`` is a register slice with a port register and an optional skid entry. Its valid can load ``port_en``, and its ready can come from a flop. The port register and the skid entry are written in one data register block, on the plain clock or behind a clock gate (GATE_CLOCK), each with its own load enable. When a slice has both the skid entry and GATE_CLOCK, the two registers share the gate, which opens in any cycle that loads either of them. The reorder buffer's R and B outputs and the completer's AR, AW, W and R stages are built from it.
* ``atl_gated_bank`` is a flop array with one write port, clocked in groups through clock gates. A group's gate opens only in a cycle that writes one of its entries (and in reset, for a bank with a reset value). The completer's slot sources, issue epochs and slot links, the reorder buffer's append attributes and local read lengths, the timeout engine's tag information and the gated storage of the flop FIFO use it. Banks that are written by several ports in one cycle, or set and cleared bit by bit (tag state, health, ID lists, drain trackers, slot and completion flags, walk flags), keep their own gates.
* ``atl_read_stage`` is the two-entry read stage behind a RAM, shared by the RAM FIFO and the link's receive queues.

The flop FIFO ``atl_fifo`` and the flop model of ``atl_ram_1r1w`` hold exactly DEPTH or WORDS entries, but their pointers and addresses span the next power of two. Where the two differ, we read through a table padded with zero words up to the full range, so a pointer past the last entry reads zero in simulation and in the netlist alike instead of an undefined value. The reorder buffer's three-entry read output queue takes this path. So do its 576-word list of next tokens and the ingress's 516-entry request queue in simulation and lint, but synthesis maps those two to register-file macros, where a row past the last tile reads zero and an address past the end within the last tile reads a macro word that is never written. At a power of two the read is a plain array index. ``atl_rr_pick`` reads its group through the same kind of table when its group count is no power of two.

Every unit is parameterized in its tag count, so the formal harness can build the tracking core at 8 tags.

Tags, tokens and generations
----------------------------

A tag (0 to 511) indexes the outstanding-request table. Its 4-bit generation is incremented on every allocation, goes out in the request and comes back in the response. The free list is a FIFO, so a tag is reused only after every other free tag. After reset the free list hands out 0, 1, 2 and so on from a counter, and only tags that come back are written to its RAM, so no initialization pass is needed.

AXI order is kept with tokens. Tokens 0 to 511 are the tags. Tokens 512 to 575 are local tokens for requests that complete inside the block (unsupported, decode errors, failed destinations, all tags quarantined). They never go on the link, so a local completion never waits for a tag.

Each tag has a link state and a return state, and it goes back to the free list when both are idle.

.. list-table::
   :header-rows: 1

   * - Link state
     - Meaning
   * - FREE
     - Not in use on the link
   * - PENDING
     - Allocated, the message is not sent yet (waiting for credit or a session)
   * - OUTSTANDING
     - Sent, a response is expected
   * - QUARANTINED
     - Aborted after it was sent, a late response may still come
   * - ABORTED_UNSENT
     - Aborted before it was sent, the TX stage discards the message

The return state is busy from allocation until the last R beat or the B response of the token has been accepted on AXI. Completion state and read data are indexed by token, so a tag is never reused while its old completion waits for its turn.

Every event on a tag is judged by ``atl_ort`` against the state in the cycle it applies the event, and no other unit acts on a state it read earlier:

* Send: the TX stage launches a message only when the table grants PENDING to OUTSTANDING in that cycle.
* Response: claimed if the tag is OUTSTANDING and the generation, session, source, type and length fit. If the tag is QUARANTINED and generation, session and source match, it is a late response, which releases the tag. Anything else is dropped.
* Abort: PENDING becomes ABORTED_UNSENT and OUTSTANDING becomes QUARANTINED. A response to the same tag in the same cycle wins and the abort is dropped. A send grant in the same cycle also wins, and the abort then quarantines the tag.
* Only a successful abort produces the error completion, the strike and the log record. A timeout that lost is found again on the next pass if it is still due.

We compare the session for QUARANTINED tags too. Without that, a response from before a reset could release a quarantined tag whose own late response is still on its way.

Request path
------------

Ingress handles one request per cycle. An AR goes into the AR skid queue at once. An AW is checked first and then waits in a staging queue until all of its W beats are in the write data buffer, so a write whose data is late never holds the reads behind it in the in-order request queue. An unsupported AW never enters the buffer. Its W beats are taken and dropped, and it completes after WLAST, so a burst longer than the buffer cannot block the write channel.

ARREADY, AWREADY and WREADY are flops, so each is computed a cycle ahead from the room that the AR queue, the staging queue and the buffer will have after this cycle's pushes and pops. While a write is open, WREADY follows the room in the buffer, because the beat belongs to the oldest staged AW whose data is not complete. With no write open we raise WREADY only for an AW that is already waiting (AWVALID high and AWREADY low), because AXI holds that AW until it is taken, and the first beat then goes in the same cycle as its AW. A beat that comes with a fresh AW is taken one cycle after it. For example, a master that drives AW and its first W beat together against an idle port sees AWREADY in the first cycle and WREADY in the second.

The AR skid queue and the write staging queue store the raw address. A round-robin pick takes one request per cycle from their heads, in the order that the interface specification gives (section Requests at AXI), and a stage of its own registers it. The aperture subtract runs from that register, split at bit 32 into a carry-select, because a 64-bit subtract straight from the AXI pins does not fit the cycle. The pipeline then checks the request, decodes the address through the map RAM and reads the ID's class (stages 1 and 2), shows the destination to the health manager (stage 3), and allocates (stage 4). A link request takes the free-list head, reserves its read beats, appends its token to its ID's list in the reorder buffer, and is written to the context RAM and the timer RAM.

Allocation decides from flops only. The health manager answers each lookup from a flop that holds the state the destination has in the cycle after it was shown, because the changes of the showing cycle are forwarded into it. Stage 3 shows its destination one cycle ahead, so stage 4 judges a request in its first cycle by that answer, and while it waits by the answer to its own destination. Either way the request is judged against the state its destination has in the allocation cycle, which the interface specification gives as the rule. A request that waited for a tag while its destination failed therefore completes locally with DEST_FAILED instead of following the drain marker. We split it this way because a lookup that returned in its own cycle would take the destination from ingress through the health manager's 1,024-way state mux and back into the allocation decision, across two unit boundaries, and no split of the period between the units leaves both sides room for that.

The read slots and local tokens are counted in ingress too. ``rsv_count_q`` starts at the 512 slots, loses a read's beats in the cycle it allocates and gains one for each slot that the reorder buffer gives back. ``local_free_q`` holds a free bit per local token, and the lowest free token is taken next. The reorder buffer sends its returns from flops, a slot once it has passed through the slot free-list RAM and a local token one cycle after its last R beat or its B response was taken on AXI. The counts can therefore only lag the buffer's own, never run ahead of it, and a bound checker at the core holds them to that and to equality whenever the buffer is empty.

When the free list is empty, ingress waits while any tag is PENDING or OUTSTANDING, because such a tag comes back within 1.25T. When every tag is QUARANTINED nothing comes back until a late response or a drain, so link requests complete locally with TAGS_QUARANTINED. The test is on all 512 quarantine bits, so a free list that only holds back a tag for the error log is waited out like an empty one.

The TX stage takes the request queue in order. Reads and drain markers go to the header lane and writes to the data lane with their buffered beats. A pre-head register sits between the request queue and the head, so that the head's destination is shown to the health manager a cycle before it becomes the head, in the same way as stage 3 does for allocation. A head whose tag is ABORTED_UNSENT is discarded. A PENDING head whose destination is FAILED in that cycle is first aborted by the table, which completes it with NOT_SENT, and is then discarded. Otherwise the head waits for credit and a session, and goes out on the table's grant. TX shows every link head to the table and tells it with ``req_send`` whether the head could launch in that cycle. Only the grant waits for ``req_send``, so a discard needs no credit, and an aborted write frees its buffer slots even while the link layer withholds credit.

Error log records
-----------------

A timeout abort is captured by the table with its error code, tag, generation and destination. The AXI ID and address live in the context RAM, whose single read port the matcher uses for every response header, so the record cannot always be finished at once. ``atl_ort_log`` keeps the captured records in an 8-entry queue of flops, lane 0 ahead of lane 1 when both capture in one cycle. In every cycle in which the matcher leaves the port idle, the oldest entry reads its context, leaves the queue and goes to the register block one cycle later with the read data.

A link that delivers a response header in every cycle, even stale ones that no request asked for, would keep the port busy for good, so the wait is bounded. A counter in ``atl_ort_log`` counts the cycles the oldest entry has waited. When it reaches LOG_WAIT_LIMIT (16, a parameter of ``atl_ort``) we set a steal flop, which drives ``ctx_steal`` on the matcher interface for exactly one cycle. The matcher holds ``rx.ready`` low while ``ctx_steal`` is high, so in that cycle it takes no beat, the port is idle and the entry reads. The RX queue keeps the beat and its credit, so the stall only delays it. Because the steal comes straight from a flop, no path from the table reaches the matcher's ready within the cycle. With no entry waiting the matcher keeps its one beat per cycle, and under full-rate responses each record costs one matcher cycle, at most one in 17. The queue is as deep as the log, so a full queue would fill an empty log by itself, and a capture that finds it full would find the log full too unless software pops in the meantime. For example, with 12 timeouts on consecutive cycles under full-rate responses, the first 8 wait in the queue and the last 4 are dropped and counted. The 8 records then reach the log one every 17 cycles while the responses go on, or one per cycle once they pause.

A queued tag can be released while it waits (a late response or a drain, once its abort has been returned on AXI), and a new allocation would then overwrite its context. We hold back neither the release nor the free-list head, because both would put comparators on the release and allocation paths, which are among the tightest in the block. Instead the queue compares each tag pushed into the free list with its entries and marks a match. While any valid entry is marked, the table offers no tag at all. The mark is a flop set in the cycle after the push, and the free FIFO needs at least that long to show the tag at its head. The block ends in the cycle after the entry's context read, so the allocation's write never meets the read. The case is rare, because it needs the late response and the AXI return both to land while the record waits, and it costs only a pause in allocation until the record has read its context. With the steal that pause ends within LOG_WAIT_LIMIT cycles of the record becoming the oldest, whatever the link delivers.

Response path
-------------

The link's VC 1 RX queue feeds the matcher one beat per cycle, except in a steal cycle of the error log queue. The matcher reads the tag's context, hands the header to the table for its verdict one cycle later and holds the data one stage for it. Claimed read data goes into reorder-buffer slots, one per beat. A read reserves its beats at allocation, so a slot is always free when its data arrives and the RX queue never backs up behind the reorder buffer.

Reorder buffer
--------------

The reorder buffer keeps one linked list per ID and channel (256 read and 256 write lists) with head and tail pointers in flops and a next-pointer RAM per channel. A token is ready when it is done and at the head of its list, and it is pushed to its channel's ready queue exactly once. Both ways of becoming ready (done while head, head while done) are evaluated in one place with same-cycle forwarding, because a miss there hangs an ID.

Aborted tokens carry a deadline, so the round-robin arbiter that moves ready IDs into each engine's ready queue of four entries takes IDs with aborted tokens first, and while an aborted token waits, the walk goes on past a done token only on an ID that holds one. IDs already in the queue are not overtaken, so up to four normal IDs can still go ahead of a newly ready aborted token. A token that is ready ahead of an aborted token on the same ID is served with priority too, because otherwise the error waits behind every answered read queued on other IDs.

Whether a completion asks for a priority return depends only on its source. The two abort lanes and the TX abort lane always do, and the matcher and ingress never do, so the buffer takes the priority of each completion input as a constant instead of registering it. Only tags keep a priority flag, because a local token is completed by ingress alone.

The per-token state (append attributes, done and head flags, error codes, priority flags) is held in flops for all 576 tokens. We read it in two parts, so that no index can pass the end of an array. A token's top bit tells the parts apart. A tag reads the 512 tag entries by its 9 low bits, and a local token reads the 64 local entries by its 6 low bits. The matcher and the abort lanes only ever complete tags, so their inputs read the tag entries alone, and the ingress input reads the local entries alone. For example, local token 515 reads local entry 3.

The R engine returns one 64 B read per cycle, on a single ID and on many. While its ready queue is empty it walks the next pointers speculatively, with the next-pointer RAM output feeding its own read address through one mux, and checks done on the registered token one stage later. A token found not done stays at the head for the done-while-head path. While the queue holds a token, we take that token instead and park the walk's next token for one cycle. A parked token that is done is loaded if the engine is free, and otherwise it leaves by the same stop path as a walk candidate, so a successor that is not done yet never costs a return cycle.

Each channel ends in an output register, so every R and B output comes from a flop. The register takes the head of its queue when it is empty or when its beat is accepted, and a beat counts as returned only when the valid flop and the ready are both high. Slots, reservations and return done follow that accepted beat. The R queue in front of the register has three entries, so the read engine still holds four beats at most. The R payload register is 512 bits wide, and it sits behind a clock gate whose enable is its load. Return done to the table shares one port between the channels, and a channel whose return loses it must keep its register empty in the next cycle. Because the valid is a flop, that hold is decided a cycle early from the arbiter's next pending state.

The valid flop loads ``port_en`` together with a full flag, and the full flag alone keeps the beat. When ``port_en`` falls the valid drops at the next edge and the beat stays in the register, so a beat that ``port_en`` hides is never lost or taken twice while the unit still runs. At the top the unit reset follows two cycles later and clears both flags.

Timeouts
--------

A global timebase ticks every TIMEBASE_DIV cycles. Each of the four classes has a 6-bit epoch counter that advances every EPOCH_TICKS ticks, so its epoch is E = EPOCH_TICKS x TIMEBASE_DIV cycles and its timeout is T = 32E. No counter per entry runs. Each timer entry stores the issue epoch, and the sweep reads the timer RAM one word of eight entries per cycle. An entry that is live and 33 or more epochs old is due, because age 33 means more than 32E = T has passed. The sweep never stalls. A word read in one cycle is judged in the next, and its due entries are registered and set into an expired map in the cycle after that. Two lanes, one for reads and one for writes, take one abort each per cycle from the map to the table.

A mark must never outlive its request, because the table would apply it to the next request on the tag. We keep a mark only while its tag is live (quarantined, for a release walk) in the judge cycle, in the cycle it enters the map and in every cycle it stays there, and a lane takes only a tag that is live in the cycle it is offered and in the cycle it reaches the table. Between two requests a tag is free for at least one cycle, so a state that holds over two cycles in a row belongs to one request. For example, if a due tag is answered in its judge cycle and reallocated in the next, the registered mark meets the free cycle when it enters the map and is dropped.

An allocation is registered for a cycle before it is written to the timer RAM, so the RAM's write port moves only when a tag is allocated and sits still while the block is idle. The RAM returns the old word when it is written in the cycle it is read. An allocation made one cycle before the read or in the read cycle is therefore forwarded from the write register into the judge stage. An allocation in the judge cycle needs no forwarding, because its tag is free in that cycle and its old entry is masked.

At the smallest T (E = 105 cycles, T = 3,360 cycles, 1.25T = 4,200) an entry is found by 33E + 64 = 3,529 cycles after issue, and its error then waits only for the error beats of other aborted reads, which the read-beat reservation bounds to 512. The sweep runs only while a tag is live or a walk is pending, so the timer RAM sits still when traffic does.

The sweep also runs destination walks. Up to four destinations join a pass at word 0 and leave it at its end. An abort walk aborts every live entry of its destination, and a release walk releases every QUARANTINED one. A walk sees every entry allocated up to the cycle in which its word is read. Its hits pass through the same mark stage as due entries, and the walk reports done only once its last word has left the stage and its map is empty.

Destination health
------------------

Each destination has a state and a 4-bit strike counter in flops, so strikes and clears never compete for a RAM port. A successful timeout adds a strike and a claimed response clears the destination's strikes. Entering FAILED starts an abort walk, writes one log record and raises the interrupt. A drain sends a marker through the request queue behind every earlier request. The drain's timer stands still while the low-power control holds back sending (from the rise of ``lp_req`` until ``lp_ack`` has fallen again), because the marker cannot leave before then and a slow wake-up would otherwise time the drain out. We chose this over starting the timer when the marker leaves on the link, which would need a report back from the TX stage. The drain's answer starts a release walk, and the destination stays DRAINING until that walk has finished, so no new request to it can be released by the old walk. An answer that no drain slot takes (wrong marker, source or session, or a drain that is no longer waiting) gives a drop pulse on a port of its own one cycle later, which the register block counts in ``CNT_DRAIN_DROPPED``.

The four lookups of ingress (stage 3, stage 4, pre-head and head) each have an answer flop here. One function gives the next state of a destination from the control port, the clear and the two strike ports in the order the banks apply them, and both the bank flops and the answer flops take their value from it, so an answer can never differ from the bank. An answer flop loads only when its value changes.

Completer
---------

In the bridge build the completer takes inbound requests from VC 0 into one of 256 slots and issues them on its AXI4 master with the local base address added and the source node's low eight bits as the AXI ID. It keeps a read list and a write list of slots per ID, because local memory may return a B before an earlier read's R data. Read data is collected and sent as one response message. A local timeout, by the same epoch scheme, answers a slot with status 3 and drops the late local response. A drain marker is answered after every earlier request from its source has been answered.

Every output of the AXI4 master comes from a flop. AR, AW and W each have a port register and one skid entry behind it. A request goes straight into the port register when that is empty or being taken, and into the skid entry only when the port register is stalled. The channel therefore still moves one beat per cycle while local memory is ready, and it takes a new request while its skid entry is empty. R and B from local memory pass through two-entry slices before the list lookup. RREADY and BREADY are flops set from the slice occupancy after this cycle's push and pop, so a full slice never sees another beat. The port valids and the two readies load ``port_en``.

Responses leave through a two-stage transmitter. Stage 0 picks a message from the read, write, timeout and drain answer queues and reads the slot's context, and stage 1 builds the header. It builds only the fields that a response can set (status, class, destination, the message fields of the package and the low two bits of the type), and the two-entry output queue holds those 47 bits. The full header is formed at the queue's output, with the top type bit set and the address, protection and reserved fields at zero. A read response takes its destination from the request's source in the context word, and a drain answer takes it from the marker's source, kept by the drain tracker.

Link interface
--------------

``atl_link`` fills the two TX lanes from the request queue and, in the bridge build, from the completer's responses. A message starts only when its VC holds credit for every beat, and it owns its lane until its last beat. The TX valids, ``tl_ready``, the RX credit outputs and ``lp_req`` are all flops.

``tl_ready`` is a flop that clears on a low ``port_en`` and sets in the next cycle with ``port_en`` high. The TX and RX lane logic reads that same flop, so a beat is sent or taken only in a cycle in which the link layer also sees ``tl_ready`` high. A message that a reset cuts off on a TX lane is never finished. The link layer discards it when ``tl_ready`` falls.

Each VC has a receive queue whose depth is the credit that the block advertises. Every beat popped from a queue owes one credit, and the full depth is owed from reset, so it goes out as soon as ``tl_ready`` is high. The credit outputs are flops, so a credit handed over at the edge where ``port_en`` clears them is lost. This does no harm, because the owed counts are reset to the full depth behind it.

The header layout is given in the interface specification (section Message header), and ``atl_pkg`` declares it as ``atl_hdr_t``. The fields that every unit copying a header keeps (tag, generation, session, source, length and marker) form one struct of the package, ``atl_msg_fields_t``. Its function ``unpack_msg_fields`` takes them from a header, and ``pack_msg_fields`` puts them back into a header whose other fields are zero. Each unit keeps the type and any other field it reads beside that struct, and never a field that it only ever sets to a constant, because synthesis ties such flops off while the RTL would hold X in them.

The TX lanes register the header of each beat. The fields that a request can set (address, protection, class, destination, the message fields and the low two type bits) load without reset. The reserved field, the status and the top type bit, which marks a response, are reset, because the header lane carries only requests and, in the requester build, so does the data lane. In the bridge build the data lane also carries the completer's responses, so there its status and top type bit load without reset. The reserved field is zero in every message and stays reset on both lanes.

A queue stores only the header fields that its reader uses, because a RAM column that nothing reads is still built and only later removed by synthesis.

.. list-table::
   :header-rows: 1

   * - Queue
     - Build
     - Entry
     - Bits
   * - VC 1
     - both
     - the last flag, three framing flags (start, held, broken), the fields the matcher reads (type, tag, generation, session, source, length, status and marker) and 512 data bits, without byte enables
     - 552
   * - VC 0
     - bridge
     - the last flag, three framing flags, every request field but the destination and status, 512 data bits and 64 byte enables
     - 683
   * - VC 0
     - requester
     - the first-beat flag only, so that each dropped message is counted once
     - 1

A header-lane entry in the bridge's VC 0 queue writes only its flags and header columns, to save RAM power.

The VC 1 queue and the bridge's VC 0 queue frame the data-lane messages as they are written. A beat taken while no message is open starts one, and the beat with eop ends it. The queue counts the beats, and a start without sop, a sop inside a message or a fifth beat marks the message broken. A one-beat message keeps its verdict in its own framing flags. A message of more than one beat is marked held in its first entry, and its verdict (the real beat count and the broken flag) goes at its end into a small flop queue of half the queue depth, whose head sits in a register. A held first beat waits at the read stage until its verdict is at the head, so a multi-beat message reaches its reader only once its last beat is in, and back-to-back messages still leave at one beat per cycle. A message of more than four beats gets its verdict at its fifth beat, so that it can never hold the queue on its own credit. In the bridge's VC 0 queue the beats that a message's first header asks for (len for a write, none otherwise) are registered at the first beat, and a message whose count differs is broken too, so the completer needs no compare. The reader sees a broken message as type 7, which the matcher counts as malformed and the completer drops whole.

The low-power control has three states: run, request and exit. ``lp_req`` is a flop loaded from the next state, so it rises and falls in the same cycle as the state. ``lp_block`` is high in every state but run, and while it is high ingress allocates nothing, the TX stage sends nothing and the drain timers stand still. A reset puts the state machine into exit rather than run, because the link layer may still be in its low-power state from before the reset. Nothing is then sent until ``lp_ack`` is low, while ``lp_req`` stays low from the first edge of the reset.

Clock enables and reset
-----------------------

Every register has an explicit enable and RAM enables are driven only for real accesses. The large flop banks (tag state, ID lists, destination state and strikes) sit behind ``atl_clock_gate`` instances enabled by the bank's writes. During idle only the timebase and epoch counters toggle.

``rst_n`` goes only to ``atl_reset``, where it loads one top flop and, through ``port_en`` below, the port output flops. The top flop is copied into one flop per unit (eight in the requester build, nine with the completer), and each copy is the synchronous reset of its unit, so every reset tree starts from a flop of its own and gets a whole cycle. The copies are equal, so all units leave reset in the same cycle. They carry a keep attribute, so synthesis does not merge them back into one.

The port output flops need to go idle sooner than that. ``atl_reset`` also gives ``port_en``, which is low while ``rst_n``, the top flop or the first copy is low. Every flop that drives a valid, a ready, a credit, ``lp_req``, ``apb_pready`` or ``irq`` loads ``port_en``, so it clears at the first edge that samples ``rst_n`` low. The units behind the ports then run on their old state for two more cycles before their copies reset them, and no port shows it. After ``rst_n`` rises, ``port_en`` comes back in the cycle after the units' last reset edge, and the readies rise one edge later. The interface specification counts these edges. Data and payload flops are not cleared, because nothing reads them while their valid is low.

.. list-table::
   :header-rows: 1

   * - Unit
     - Output flops that load ``port_en``
   * - Ingress
     - ARREADY, AWREADY, WREADY
   * - Reorder buffer
     - RVALID, BVALID
   * - Link interface
     - ``tl_ready``, ``tl_tx_d_valid``, ``tl_tx_h_valid``, ``tl_rx_credit_vc0``, ``tl_rx_credit_vc1``, ``lp_req``
   * - Registers
     - PREADY, PSLVERR, ``irq``
   * - Completer
     - ARVALID, AWVALID, WVALID, RREADY, BREADY of the master

In the register block PREADY and PSLVERR are loaded in every cycle, so the port reset clears them from any state, and an access that is still selected when the reset ends is decoded again as a new one. ``irq`` is registered from the next interrupt status and enable, so it changes in the same cycle as the status register does.

Review fixes
------------

Several rules above come from cases that the design reviews found. The design review record gives each case with the test that covers it. Those that shaped the design are these:

* the TX stage never discards a PENDING head,
* an AW is checked before it is staged,
* timeout and walk marks are masked with the live state every cycle,
* the session is compared for QUARANTINED tags,
* a request is judged against its destination's health in its allocation cycle,
* tokens ahead of an aborted token on its ID are returned with priority.
