Ashtabula-TL interface specification
====================================

Ashtabula-TL is the transaction layer of a load-store scale-up link. It takes AXI4 reads and writes from the local fabric, sends them as request messages to remote nodes through the link layer, and returns the remote responses on AXI. Every request that gets no response becomes an error at AXI between T and 1.25T after issue, and a late response is never delivered against a reused tag. This page gives everything that is seen at the ports and registers, fully enough to verify the block from it.

There are two builds. The requester build (``atl_requester_top``) has the AXI4 slave, the link port and APB. The bridge build (``atl_bridge_top``) adds the completer, which serves requests from remote nodes through an AXI4 master into local memory.

Clock and reset
---------------

The block has one clock (``clk``, 333 MHz in the reference flow) and one synchronous active-low reset (``rst_n``), so a reset always covers the whole block. A reset returns every tag to free with generation 0, every destination to healthy, every queue to empty, the counters and the error log to zero, and the session to invalid. RAM contents are not reset and never need to be. Every address map entry reads as not valid after reset, so every request completes with DECODE until software has written the map.

The block registers ``rst_n`` before any unit sees it. In the cycles below, edge *n* is the rising edge of ``clk`` at which ``rst_n`` is first sampled low, and edge *m* is the first at which it is sampled high again. A reset may be as short as one cycle (*m* = *n* + 1).

.. list-table::
   :header-rows: 1

   * - Edge
     - What happens
   * - *n*
     - Every valid, ready and credit output is cleared, and so are ``lp_req``, ``apb_pready`` and ``irq``. From the cycle after edge *n* every port is idle. A transfer that completes at edge *n* still counts as taken before the reset, so the reset discards it like any other transfer in flight: an AXI request or W beat taken then is never answered, an APB write taken then is undone, and a link message received then is dropped. No transfer completes after edge *n* until the readies rise again.
   * - *n* + 1, *n* + 2
     - The units still run on their old state, but no port shows it. Their state is reset from edge *n* + 2 on.
   * - *m* + 1
     - The last edge at which the units are held in reset.
   * - *m* + 2
     - The units leave reset together. ``s_axi_arready``, ``s_axi_awready`` and ``tl_ready`` rise after this edge, and so does ``apb_pready`` for an access that is waiting. The outputs stay idle from edge *n* to edge *m* + 2 for a reset of any length.

An access presented in the first cycle after ``rst_n`` rises waits for its ready and then completes normally, with the block in its reset state. An APB access that is still selected when the reset ends is answered as a new access. A link request waits in the table (pending, with its timer running) until software has written a session. If ``lp_ack`` is still high when the reset ends, the block treats the link as leaving low power. It allocates nothing, local requests included, and sends nothing until ``lp_ack`` has fallen, so an AXI request can wait at its ready until then.

In the bridge build the AXI slave of local memory must be reset together with the block, from the same ``rst_n``. Otherwise a response to a request that the completer issued before the reset could come back on an AXI ID that a new request uses, and would be taken for its answer. AXI requires the same of both ends of any channel.

Every output port is driven by a flop or by the read port of a RAM. No combinational path runs from an input port, ``rst_n`` included, to an output port.

Ports
-----

Common ports
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``src_node``
     - in
     - 10
     - Strap: this port's node number, sent as the source of every request and response
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled interrupt status bit is set

AXI4 slave
~~~~~~~~~~

The slave has 512-bit data, 8-bit IDs and 64-bit addresses. ``s_axi_ruser`` and ``s_axi_buser`` carry the error code of the table in `Errors at AXI`_. Every AXI4 signal not listed (QoS, region, user on requests) is absent.

.. list-table::
   :header-rows: 1

   * - Channel
     - Signals (width)
   * - Write address
     - ``s_axi_awid`` (8), ``s_axi_awaddr`` (64), ``s_axi_awlen`` (8), ``s_axi_awsize`` (3), ``s_axi_awburst`` (2), ``s_axi_awlock`` (1), ``s_axi_awcache`` (4), ``s_axi_awprot`` (3), ``s_axi_awvalid``, ``s_axi_awready``
   * - Write data
     - ``s_axi_wdata`` (512), ``s_axi_wstrb`` (64), ``s_axi_wlast``, ``s_axi_wvalid``, ``s_axi_wready``
   * - Write response
     - ``s_axi_bid`` (8), ``s_axi_bresp`` (2), ``s_axi_buser`` (4), ``s_axi_bvalid``, ``s_axi_bready``
   * - Read address
     - ``s_axi_arid`` (8), ``s_axi_araddr`` (64), ``s_axi_arlen`` (8), ``s_axi_arsize`` (3), ``s_axi_arburst`` (2), ``s_axi_arlock`` (1), ``s_axi_arcache`` (4), ``s_axi_arprot`` (3), ``s_axi_arvalid``, ``s_axi_arready``
   * - Read data
     - ``s_axi_rid`` (8), ``s_axi_rdata`` (512), ``s_axi_rresp`` (2), ``s_axi_ruser`` (4), ``s_axi_rlast``, ``s_axi_rvalid``, ``s_axi_rready``

A W beat is taken no earlier than the cycle in which its AW is taken. The first beat goes with its address when the AW was already waiting in the cycle before (``s_axi_awvalid`` high and ``s_axi_awready`` low), and otherwise one cycle after it, because ``s_axi_wready`` is a flop that rises only for a write it already knows of. Beats sent ahead of their AW wait for it. The block's timeout bounds assume that the master accepts R and B responses. A master that holds RREADY or BREADY low delays every completion behind it by as long.

APB4 slave
~~~~~~~~~~

``apb_psel``, ``apb_penable``, ``apb_pwrite``, ``apb_paddr`` (12), ``apb_pwdata`` (32), ``apb_pstrb`` (4), ``apb_pprot`` (3) in, and ``apb_prdata`` (32), ``apb_pready``, ``apb_pslverr`` out. An access to an unmapped offset completes with ``apb_pslverr``. The three outputs come from flops, so every access takes at least one wait state. Accesses to the address map and the class table wait longer. The wait states are listed in `APB access`_ and the registers in `Register map`_.

Link port
~~~~~~~~~

The link port has two lanes in each direction. The data lane carries one beat per cycle of any message, with the 128-bit header on the first beat beside 512 bits of data and 64 byte enables. The header lane carries header-only VC 0 messages (read requests and drain markers), one per cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``tl_tx_d_valid``, ``tl_tx_d_sop``, ``tl_tx_d_eop``
     - out
     - 1 each
     - TX data lane beat, first beat, last beat
   * - ``tl_tx_d_vc``
     - out
     - 1
     - Virtual channel of the beat's message
   * - ``tl_tx_d_hdr``, ``tl_tx_d_data``, ``tl_tx_d_be``
     - out
     - 128, 512, 64
     - Header (meaningful with ``sop``), data, byte enables
   * - ``tl_tx_h_valid``, ``tl_tx_h_hdr``
     - out
     - 1, 128
     - TX header lane, always VC 0
   * - ``lk_tx_credit_vc0``, ``lk_tx_credit_vc1``
     - in
     - 2 each
     - TX credits returned by the link layer, in beats, 0 to 2 per cycle
   * - ``lk_rx_d_valid``, ``lk_rx_d_sop``, ``lk_rx_d_eop``, ``lk_rx_d_vc``, ``lk_rx_d_hdr``, ``lk_rx_d_data``, ``lk_rx_d_be``
     - in
     - as TX
     - RX data lane
   * - ``lk_rx_h_valid``, ``lk_rx_h_hdr``
     - in
     - 1, 128
     - RX header lane, always VC 0
   * - ``tl_rx_credit_vc0``, ``tl_rx_credit_vc1``
     - out
     - 2 each
     - RX credits returned by the block, in beats, 0 to 2 per cycle
   * - ``tl_ready``
     - out
     - 1
     - The block can take traffic (see `Credits and tl_ready`_)
   * - ``lp_req``
     - out
     - 1
     - Low-power request
   * - ``lp_ack``
     - in
     - 1
     - The link layer is in its low-power state

AXI4 master (bridge build)
~~~~~~~~~~~~~~~~~~~~~~~~~~

The bridge build adds ``m_axi_*`` with the same channels and widths as the slave, without ``ruser`` and ``buser``. It is described in `Completer`_.

Requests at AXI
---------------

A request is supported when it is INCR, has 64 B beats (AxSIZE 6), 1 to 4 beats (AxLEN 0 to 3), a 64 B aligned address, and stays inside one 4 KB page. Anything else completes locally with UNSUPPORTED. A write with more beats than the block buffers (AWLEN up to 255) is still accepted: its W beats are taken and dropped, and B is returned after WLAST. Exclusive accesses are treated as normal accesses and answered OKAY, which AXI defines as an exclusive failure. The cache attributes are ignored and the protection bits travel in the message.

Reads are queued in the order of their AR handshakes. A write waits in a staging queue, in the order of its AW handshake, until its last W beat has been taken, so that a write never holds the requests behind it while its data comes in. One request per cycle moves from the two queues into allocation. When only one queue has a request ready, that request goes. When both have, the two take turns: the one whose queue did not go last goes, and after a reset a read goes first. Requests are then allocated one at a time, in the order in which they left the two queues. Reads therefore keep their AR order and writes their AW order, but the order between a read and a write is free. A read can be allocated after a write whose last W beat was taken after its AR, and a write after a later read, for example when either queue holds a backlog. Where a read and a write meet on one destination, which of them is judged first against a change of its state follows this order (see `When a request is judged`_).

A request to a remote node takes one of 512 link tags, and a read also reserves one of 512 read data slots for each of its beats. A request that completes locally (see `Ordering at AXI`_) takes one of 64 local tokens instead. A request that finds no free tag, not enough free slots or no free local token waits, and every request behind it waits too, whatever it needs. So 512 reads of 64 B can be outstanding at once, but only 128 reads of 256 B, because those hold all 512 slots. Writes reserve no slots. How soon a waiting request goes once its slots or its token come back is given in `When a request is judged`_.

Address decode
~~~~~~~~~~~~~~

The aperture starts at ``APERTURE_BASE`` (``APERTURE_HI`` and ``APERTURE_LO`` together) and holds 1,024 windows of 2\ :sup:`WINDOW_SHIFT` bytes. For an address A:

* offset = A - APERTURE_BASE, and A is outside the aperture when A < APERTURE_BASE or offset >> WINDOW_SHIFT >= 1,024,
* the window is offset >> WINDOW_SHIFT, and the address map entry of that window gives a valid bit and a 10-bit destination node,
* the message address is the offset inside the window, offset & (2\ :sup:`WINDOW_SHIFT` - 1).

A request outside the aperture, or on a map entry that is not valid, completes locally with DECODE. For example, with APERTURE_BASE = 0x40_0000_0000 and WINDOW_SHIFT = 30, address 0x40_8000_0040 is window 2 at offset 0x4000_0040 - 0x4000_0000 = 0x40 inside it.

Traffic class
~~~~~~~~~~~~~

Each AXI ID has a 2-bit traffic class in the class table. Every request on one ID uses that ID's class, so an abort never waits behind an earlier same-ID request with a longer timeout. Software changes a class only while the ID has no request in flight. The class selects the timeout (see `Timeouts`_) and travels in the message.

Ordering at AXI
~~~~~~~~~~~~~~~

Responses on one ID are returned in request order, reads and writes separately, as AXI requires. Responses on different IDs, and a read and a write on the same ID, may be returned in any order. A local completion (UNSUPPORTED, DECODE, DEST_FAILED, TAGS_QUARANTINED) keeps its place in its ID's order like any other request. Every accepted request completes exactly once. A read returns exactly AxLEN+1 beats even when it fails. The data of a failed read is not meaningful.

Errors at AXI
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Code (RUSER, BUSER)
     - Value
     - RRESP, BRESP
   * - Success
     - NONE
     - 0
     - OKAY
   * - Unsupported request
     - UNSUPPORTED
     - 1
     - SLVERR
   * - Outside the aperture or invalid map entry
     - DECODE
     - 2
     - DECERR
   * - Destination FAILED or DRAINING in the request's allocation cycle
     - DEST_FAILED
     - 3
     - SLVERR
   * - Every tag in use is quarantined
     - TAGS_QUARANTINED
     - 4
     - SLVERR
   * - Aborted before it was sent (timeout, destination failure)
     - NOT_SENT
     - 5
     - SLVERR
   * - Read timed out
     - READ_TIMEOUT
     - 6
     - SLVERR
   * - Write timed out, outcome unknown
     - WRITE_UNKNOWN
     - 7
     - SLVERR
   * - Read aborted because its destination failed
     - DEST_ABORT_READ
     - 8
     - SLVERR
   * - Write aborted because its destination failed, outcome unknown
     - DEST_ABORT_WRITE_UNKNOWN
     - 9
     - SLVERR
   * - Remote memory returned SLVERR
     - REMOTE_SLVERR
     - 10
     - SLVERR
   * - Remote memory returned DECERR
     - REMOTE_DECERR
     - 11
     - DECERR
   * - Remote completer timed out locally (a write's outcome is unknown)
     - REMOTE_TIMEOUT
     - 12
     - SLVERR

A request that was sent and then aborted (codes 6 to 9) may still have been performed at the destination. A request reported NOT_SENT was never sent.

Link messages
-------------

Message header
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 2:0
     - type
     - 0 read request, 1 write request, 2 drain marker, 4 read response, 5 write response, 6 drain answer. Other values are malformed.
   * - 11:3
     - tag
     - Link tag, 0 to 511
   * - 15:12
     - gen
     - Generation of the tag, echoed in the response
   * - 19:16
     - session
     - Session value, echoed in the response
   * - 29:20
     - src
     - Source node
   * - 39:30
     - dst
     - Destination node
   * - 41:40
     - class
     - Traffic class of the request
   * - 43:42
     - len
     - Beats of the request minus one
   * - 45:44
     - status
     - In responses 0 OKAY, 1 SLVERR, 2 DECERR or 3 completer timeout, and 0 in requests
   * - 47:46
     - marker
     - Drain marker number, echoed in the drain answer
   * - 50:48
     - prot
     - AXI protection bits of the request
   * - 63:51
     - reserved
     - Sent as zero, ignored on receipt
   * - 127:64
     - addr
     - Offset inside the destination's window (requests), zero in responses

A response echoes tag, gen, session, class and len of its request, has src set to the responder and dst to the requester. In responses prot is 0, read and write responses carry marker 0, and a drain answer has status 0 and len 0.

Messages, lanes and virtual channels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Message
     - VC
     - Lane
     - Beats
   * - Read request
     - 0
     - header
     - 1
   * - Write request
     - 0
     - data
     - len+1, header and data beat 0 on the first beat
   * - Drain marker
     - 0
     - header
     - 1
   * - Read response
     - 1
     - data
     - len+1, or 1 without data when status is not OKAY
   * - Write response
     - 1
     - data
     - 1
   * - Drain answer
     - 1
     - data
     - 1

Messages never interleave on a lane. Order within a VC is the order of first beats, and within one cycle the data lane comes first. VC 0 carries requests and drain markers and VC 1 responses and drain answers, so responses never wait behind requests.

A data-lane message begins with the first beat received while no message is open on the lane and ends with the beat that carries eop. The block counts its beats as they arrive and passes a message of more than one beat on to the matcher or the completer only once its last beat is in, so such a message is judged after its last beat (a timeout that falls before then wins, and the response is late). One-beat and header-lane messages are not delayed, except that a header-lane message that arrives inside a write waits behind it. Back-to-back messages still leave at one beat per cycle. A message whose first beat lacks sop, that has a sop after its first beat, or that has more than four beats is broken, and it is dropped whole as a message of unknown type (one of more than four beats is passed on, and dropped, from its fifth beat). For example, a read OKAY with len 0 that arrives in three beats does not fit its request, is counted as malformed, and the read waits for its own answer.

Credits and tl_ready
~~~~~~~~~~~~~~~~~~~~

Credits are counted in beats per VC. A message starts only when its VC holds credits for all its beats, and a header-lane message costs one VC 0 credit. The link layer returns TX credits on ``lk_tx_credit_vc0`` and ``lk_tx_credit_vc1``, and the block returns one RX credit per beat it has consumed on ``tl_rx_credit_vc0`` and ``tl_rx_credit_vc1``. The link layer never sends more beats than it holds credits for, so the RX lanes have no ready signal. It must take the credits of every beat of a message when it starts the message, so that a header-lane message never uses a credit that a data-lane message under way still needs, because the block consumes a message of several beats only once its last beat has arrived. The beats of one received message may come with idle cycles between them. The block's receive depths are 32 beats on VC 0 and 64 beats on VC 1.

The block keeps one VC 0 credit back from data-lane writes so that a read request can start on the header lane in the same cycle. A write therefore starts when VC 0 holds its beats plus one. The link layer must advertise at least 6 VC 0 credits and 4 VC 1 credits, or a 4-beat write or response could never start.

``tl_ready`` is low in reset and rises after edge *m* + 2 of `Clock and reset`_. While it is low the link layer clears its credit state for this port, sends nothing to it and drops any credit the block returns. When it rises the block returns its full receive depth as credits (two per cycle per VC) and holds no TX credits, and the link layer returns its own receive depth to the block the same way. A reset therefore never leaves stale credits on either side. A message that a reset cuts off on a TX lane is never finished, and the link layer discards its beats when ``tl_ready`` falls.

Tags, generations and sessions
------------------------------

Every link request holds one of 512 tags from allocation until its response or abort has been returned on AXI. Each tag has a 4-bit generation that is incremented on every allocation and carried in the request. Free tags are handed out in FIFO order, so a tag is reused only after every other free tag.

The session is a 4-bit value that software writes after every reset. It is put into every request at send time and must be echoed in every response. Link requests are not sent while the session is invalid. Software must write a value that differs from the one used before the reset, and must not reuse a session value until every destination used under it has since answered a drain marker, because generations restart at reset.

A response is claimed when its tag is outstanding, its gen and session match, its source is the request's destination, and its type and length fit the request (a read OKAY has len+1 beats and the request's len, an error read response has one beat, a write response one beat). Every other response is dropped whole and counted. The table is read from the top, and the first row that applies gives the outcome.

.. list-table::
   :header-rows: 1

   * - Response
     - Outcome
     - Counter
   * - Unknown type (any type but 4, 5 and 6), broken framing, or a drain answer of more than one beat
     - dropped
     - malformed
   * - Gen differs from the tag's, or session from the current one (also while no session is valid)
     - dropped
     - stale
   * - To an outstanding tag, with source, type and length that fit
     - claimed, returned on AXI
     - claimed
   * - To an outstanding tag, otherwise
     - dropped
     - malformed
   * - To a quarantined tag, with the source of its request, whatever the type and length
     - late: the tag leaves quarantine, the data is dropped
     - late
   * - To a quarantined tag, otherwise
     - dropped
     - malformed
   * - To any other tag, whatever the source
     - dropped
     - duplicate

The beats of a response are those that the link layer delivered, whatever its header says. Drain answers (type 6) of one beat are judged as `Destination health`_ gives.

The generation catches a duplicate or late response only while its tag has been allocated fewer than 16 times since the response's own request. The link layer and the remote node must therefore never deliver a copy of a response after its tag could have been reused 16 times, which at the smallest T means never more than 16 x 1.25T after the request.

A tag whose request was aborted after it was sent is quarantined: it is not reused until its late response arrives or its destination has drained. When every tag in use is quarantined and the free list is empty, nothing comes back until a late response or a drain, so new link requests complete at once with TAGS_QUARANTINED and the interrupt status bit is set. While any tag is still pending or outstanding, a new request instead waits for a tag, because such a tag comes back within 1.25T.

Timeouts
--------

A global timebase ticks every TIMEBASE_DIV cycles, and each traffic class has an epoch of E = EPOCH_TICKS[class] x TIMEBASE_DIV cycles. Its timeout is T = 32E. A request that gets no response completes with an error between T and 1.25T after it was allocated, provided the master accepts responses. E must be at least 105 cycles, so the smallest T is 3,360 cycles (about 10 us at 333 MHz), and the largest programmable T is about 1 s at TIMEBASE_DIV = 65,535 with a suitable EPOCH_TICKS. Changing TIMEBASE_DIV or EPOCH_TICKS while requests are in flight changes their deadlines.

A request that times out before it was sent (no credit or no session) completes with NOT_SENT. One that times out after it was sent completes with READ_TIMEOUT or WRITE_UNKNOWN and adds a strike to its destination. Every timeout abort, sent or not, writes an error log record, which can wait in the table for its context as the Error log section below explains. A record that has waited LOG_WAIT_LIMIT cycles stalls the VC 1 receive queue for one cycle to read its context. The queue holds the beat and returns its credit when it is consumed, so nothing is lost, and otherwise the response path takes one beat per cycle.

Destination health
------------------

Each destination node is HEALTHY, SUSPECT, FAILED or DRAINING and has a 4-bit strike counter. A successful timeout adds a strike. A claimed response clears the strikes and returns a SUSPECT destination to HEALTHY. FAIL_THRESHOLD takes precedence, so a destination becomes FAILED when a strike leaves it at or above FAIL_THRESHOLD, whatever SUSPECT_THRESHOLD is, and it becomes SUSPECT (counted, with its interrupt) only when a strike leaves it at or above SUSPECT_THRESHOLD and below FAIL_THRESHOLD. SUSPECT changes nothing else. A threshold of 0 is never reached, and a FAILED or DRAINING destination still counts strikes but does not change state by them. The strike counter stops at 15. Software can force FAILED through the destination command register.

When a destination becomes FAILED, every request it holds completes on AXI: pending requests with NOT_SENT and outstanding ones with DEST_ABORT_READ or DEST_ABORT_WRITE_UNKNOWN (then quarantined). With 512 64 B requests outstanding to it, all complete within 1,500 cycles. New requests to a FAILED or DRAINING destination complete at once with DEST_FAILED. One error log record is written per failure, not one per aborted request.

Software starts a drain on a FAILED destination once its abort walk has finished (the status register shows it). The destination becomes DRAINING and a drain marker is sent behind every earlier request. Up to four drains can be in flight. The drain answer, which the completer sends only after every earlier request from this source has been answered, releases the destination's quarantined tags, and the destination returns to HEALTHY with no strikes once they are all released. DRAIN_TIMEOUT counts from the START_DRAIN command. A drain that gets no answer within DRAIN_TIMEOUT ticks, not counting the ticks from the rise of ``lp_req`` until ``lp_ack`` has fallen again, returns the destination to FAILED. A drain that times out writes one record and counts and interrupts as a drain timeout only, not as a new failure. Late responses that arrive while a destination is DRAINING release their own tags as usual. A drain answer is accepted only from the drained destination, with the marker number of a drain in flight and the current session. Any other drain answer, for example one that arrives after its drain timed out, is dropped and counted in CNT_DRAIN_DROPPED.

When a request is judged
~~~~~~~~~~~~~~~~~~~~~~~~

A request is judged against its destination's state in the cycle in which it is allocated, and that state includes every change made in the cycle before. If the destination is FAILED or DRAINING in that cycle, the request completes locally with DEST_FAILED and never takes a tag. Otherwise it takes a tag and enters the request queue. A link request at the head of the request queue is judged again in every cycle it waits there, and a head whose destination is FAILED in that cycle is discarded and completes with NOT_SENT. Only SUSPECT and HEALTHY destinations get requests sent to them.

The table gives what a request gets when its destination changes state while the request is on its way, with F the first cycle in the new state.

.. list-table::
   :header-rows: 1

   * - Where the request is in cycle F
     - Failure (FAILED)
     - Drain start (DRAINING)
     - Re-admission (HEALTHY)
   * - Not yet allocated, or allocated in F
     - DEST_FAILED
     - DEST_FAILED
     - sent, completes normally
   * - Allocated before F and not yet sent (in the request queue or at its head)
     - NOT_SENT, never sent
     - already completed with NOT_SENT, because a drain starts only after the abort walk has finished
     - cannot happen, because requests to a DRAINING destination are never allocated
   * - Sent before F
     - DEST_ABORT_READ or DEST_ABORT_WRITE_UNKNOWN, then quarantined, unless its response is claimed first
     - cannot happen
     - cannot happen

The cycles at the ports follow from the pipeline, counted with every queue empty, the link layer holding credit, a session written and nothing else in flight. Cycle 0 is the cycle in which the named transfer completes.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - AR handshake
     - allocation of that read
     - 6
   * - Last W beat taken, its AW already taken
     - allocation of that write
     - 6
   * - Allocation
     - first cycle at the head of the request queue, which is also the earliest send
     - 5
   * - Send
     - the header, or a write's first beat, on ``tl_tx_h_*`` or ``tl_tx_d_*``
     - 1
   * - APB access to ``DEST_CMD`` (the cycle with PREADY high)
     - first cycle in the new state (FORCE_FAIL, START_DRAIN, CLEAR)
     - 1

For example, a read whose AR is taken in cycle 100 is allocated in cycle 106. A FORCE_FAIL of its destination whose APB access completes in cycle 105 makes the destination FAILED from cycle 106, so the read completes with DEST_FAILED. If the access completes in cycle 106 instead, the read is allocated, reaches the head in cycle 111 and is discarded there with NOT_SENT. Had the access completed in cycle 111 or later, the read would have been sent in cycle 111, seen at the TX port in cycle 112, and aborted by the failure with DEST_ABORT_READ.

A request that waits for read slots or a local token is allocated a fixed number of cycles after the AXI handshake that gives back what it lacks. Every R beat of a read that took a tag gives back one slot in the cycle of its handshake, error beats included. A local completion gives back its token in the cycle of the handshake of its B or of its last R beat. The cycles below hold when the request already waits for allocation in that cycle and nothing else holds it. A read that waits for slots also needs a free tag, room in the request queue and a destination that is neither FAILED nor DRAINING. A local request must stay local, which means that its destination is not re-admitted and, for TAGS_QUARANTINED, that no tag becomes free. Neither is allocated from the rise of ``lp_req`` until ``lp_ack`` has fallen again (see `Low power`_).

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - R handshake that brings the free slots up to the beats of a waiting read
     - allocation of that read
     - 3
   * - B or last R handshake of a local completion while every local token is in use
     - allocation of the local request waiting for a token
     - 2

A request that has been waiting behind the one that goes is allocated in the next cycle if nothing holds it either. A request that reaches allocation only after the handshake is allocated in the later of the two cycles that this table and the pipeline table above give. For example, with all 512 slots held by reads of 256 B and a 64 B read waiting, an R beat taken in cycle 200 lets the read be allocated in cycle 203. With the request queue empty it is sent in cycle 208 and seen at the TX port in cycle 209. A 256 B read that finds one slot free instead waits for three more R beats and is allocated 3 cycles after the third.

Completer
---------

In the bridge build, inbound requests on VC 0 go to the AXI4 master. The master address is LOCAL_BASE plus the message address, the AXI ID is the low eight bits of the source node, the length is the message's, and the size is 64 B. The burst is INCR, AxLOCK and AxCACHE are 0, and AxPROT is the message's prot. One source's requests therefore reach local memory in the order they were sent, and each response goes back as one VC 1 message with the request's tag, gen, session, class and len. A read answer carries the status of its first local beat that is not OKAY, without data. Up to 256 requests are in flight. When none can be taken, VC 0 credits are held back, which stalls only requests. The completer also tracks up to four drain markers. A marker that finds all four trackers open waits at the head of the VC 0 receive queue, so every request behind it waits too, even with slots free, until the send stage has taken one of the four answers.

A request that gets no local response within its local timeout is answered with status 3, which the requester reports as REMOTE_TIMEOUT. The local timeout counts from the cycle in which the completer takes the request from the VC 0 receive queue, not from its arrival at the port. With a local epoch of E = LOCAL_EPOCH_TICKS x TIMEBASE_DIV cycles, which must be at least 16 cycles, the status 3 answer is queued between 32E and 33E + 256 cycles after that cycle, because a sweep of the 256 slots takes 256 cycles. It reaches the TX port 4 cycles after it is queued when no other answer of the completer is being sent. With nothing ahead of it in the receive queue, the completer takes a request at most 3 cycles after its last beat has arrived, so such an answer reaches the TX port between 32E and 33E + 263 cycles after the last beat of its request. At E = 105 the answer is queued between 3,360 and 3,721 cycles after the request was taken. These bounds hold while VC 1 has credit and the data lane is not carrying a request message, because messages never interleave on a lane. The late local response of such a request is dropped when it arrives.

The local timeout of a request runs until its local answer is queued to leave. An answer taken from local memory first waits in an input register of two entries for each of R and B, and moves on only while the completer has room for it: 16 chunks of four beats for read data, and eight places for write answers. The send stage takes up to two more messages ahead of the link. While VC 1 holds too little credit, the queued answers wait. The completer then holds at most 16 read answers and ten write answers, and two more beats of each kind in its input registers, and lowers RREADY or BREADY. The requests whose answers are not queued keep ageing, one whose answer waits in an input register included, so they can time out. At most four status 3 answers wait in the timer's queue, besides those that the send stage has taken, and while four wait there, the timer marks no further request. So after such a stall, a request older than its local timeout is answered either with status 3 or with its local answer, whichever is queued first. Either way every request is answered exactly once, and a local answer that comes after its status 3 is dropped and counted in CNT_CPL_LATE_DROPPED.

A drain marker is answered once every request from the marker's source that arrived before it has been answered, and the answer goes out behind those responses. An inbound VC 0 message of any other type is taken and dropped, and so are a write request whose beats are not len+1, a read request or drain marker of more than one beat, a write request on the header lane and a broken message. None of them reaches the AXI master or is answered. The requester build drops inbound VC 0 messages and counts them.

Low power
---------

When no tag is pending, outstanding or quarantined, every queue is empty, no drain is in flight and the completer is idle, for IDLE_CYCLES consecutive cycles, the block raises ``lp_req``. IDLE_CYCLES = 0 keeps the block out of low power. Records in the error log do not hold off ``lp_req``, and a message that has only partly arrived does. The link layer raises ``lp_ack`` once it is in its low-power state. The handshake has four phases: ``lp_req`` falls only after ``lp_ack`` has risen, and nothing is sent until ``lp_ack`` has fallen again. Nothing is allocated or sent from the rise of ``lp_req`` until ``lp_ack`` has fallen again. Any AXI request, RX beat, busy completer slot, drain in flight (such as one that software starts while ``lp_req`` is high) or waiting TX message makes the block drop ``lp_req``. The link layer can also leave on its own by dropping ``lp_ack``, and ``lp_req`` then falls in the next cycle. An inbound request that arrives in any cycle of the handshake is answered once ``lp_ack`` has fallen.

The table gives the rise of ``lp_req`` after the last event at the ports for IDLE_CYCLES = N. A link request keeps the block busy for two cycles after its R or B handshake, until its tag is free again.

.. list-table::
   :header-rows: 1

   * - Last event
     - Cycles to the first cycle with ``lp_req`` high
   * - R or B handshake of a link request
     - N + 3
   * - R or B handshake of a local completion, a beat on either TX lane, or an RX credit return
     - N + 1

An AXI request or an RX beat in the cycle before the rise stops it. One in the cycle of the rise or later is not counted, so ``lp_req`` still rises, and the event then wakes the block. A drain holds off ``lp_req`` from the cycle after the PREADY of its START_DRAIN, so a drain whose access completes in the cycle before the rise also meets it and then wakes the block. Once ``lp_ack`` is high, ``lp_req`` is low in the cycle after a wake event. A wake event that comes earlier takes effect in the first cycle with ``lp_ack`` high. For example, with IDLE_CYCLES = 8, a lone read whose R handshake is in cycle 100 raises ``lp_req`` in cycle 111. An AXI request presented in cycle 110 keeps ``lp_req`` low, and one presented in cycle 111 meets the rise. If ``lp_ack`` rises in cycle 114, that request makes ``lp_req`` low from cycle 115.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Shared resource
     - Outcome
   * - One AXI ID, reads
     - Returned in request order, whatever order the responses arrive in
   * - One AXI ID, writes
     - B responses in request order
   * - One AXI ID, a read and a write
     - Free order
   * - One address, two requests on different IDs
     - Sent on VC 0 in the order that `Requests at AXI`_ gives. The order at AXI is free, and the block does not order requests by address.
   * - One address, two requests on one ID
     - Two reads, or two writes, are sent in request order on VC 0 and performed in that order by the completer, because the link keeps order per VC and the completer's master uses one ID per source. A read and a write meet in free order, as `Requests at AXI`_ gives.
   * - One tag, a response and a timeout in the same cycle
     - The response wins and the timeout is dropped
   * - One tag, the send and an abort in the same cycle
     - The send wins and the abort then quarantines the tag, reporting the timeout or abort code of a sent request
   * - One tag, a TX-head abort and a lane abort (timeout or failure walk) in the same cycle
     - The TX-head abort goes first and the lane abort is dropped, so the request completes once, with NOT_SENT
   * - One tag, due for timeout when its destination fails
     - Either abort can reach the tag first. The request completes once, with the timeout code (with its strike and log record) or with the destination-abort code.
   * - One tag, a late response and a drain release
     - Whichever comes first releases the tag, the other is dropped
   * - One destination, a request in flight while it fails, starts draining or is re-admitted
     - The request is judged in its allocation cycle and again at the head of the request queue, as `When a request is judged`_ gives
   * - Read slots or a local token, the one that frees them and a request waiting for them
     - The waiting request is allocated only once every slot or the token it needs has come back, and no later request is allocated ahead of it
   * - One destination, its strike and its clear in the same cycle
     - The clear wins
   * - One timer word, an allocation and the sweep in the same cycle
     - The sweep sees the new entry
   * - The error log, a table record and a health manager record
     - In the same cycle the table's record goes first. A table record that waits for its context can arrive after a health manager record written later.
   * - One map entry, an APB write and a request
     - The request sees the old or the new entry, whichever the pipeline reaches first

Registers
---------

.. include:: registers.rst
