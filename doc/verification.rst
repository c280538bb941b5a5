Verification of the requester build
===================================

We check the requester build at its ports against a Python reference model of the tag lifecycle. The model and the tests were written from the interface specification and the register map only, never from the RTL. The testbench runs in cocotb on Verilator with assertions enabled, so the bound checkers fire during every test.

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

Inputs are driven just after the rising edge and every port is sampled at the falling edge. A handshake seen at the falling edge is the one that happens on the next rising edge.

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

Random tests run on fixed seeds (``TB_SEED``, default 1).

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

Running
-------

``make test_top`` runs the model's unit tests, all of ``test_top`` and the random-initial-state run. ``make perf`` runs the throughput cases and prints one line per case, such as ``perf one_id: 99.10``, and fails below 95%. Results go to ``build/tb`` unless ``TB_BUILD`` says otherwise.
