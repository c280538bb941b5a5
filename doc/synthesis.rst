Synthesis and timing
====================

Both builds are synthesized at full size (512 tags, 512-bit data, 1,024
destinations) for ASAP7 at the slow corner, with one 333 MHz clock on ``clk``.
``make synth`` runs it and leaves the netlists and reports in
``build/synth/requester`` and ``build/synth/bridge``. The tools behind the
target and the reports it writes are described in ``tools/README.rst``.

Constraints
-----------

``syn/atl.sdc`` holds the whole constraint set. It declares a 3,000 ps clock
on ``clk`` and puts a max delay of 1,200 ps (40% of the period) and a min
delay of 0 on every other input and on every output. The neighbours (AXI
fabric, APB bus and link layer) run on the same clock, so their own logic
takes up to 40% of the cycle and ours gets the rest. ``rst_n`` is an ordinary
synchronous input and is timed like the others. There are no timing
exceptions.

Note that a path from an input port straight to an output port has only 600
ps of logic under these budgets.

Memories and clock gates
------------------------

The RAM wrappers keep arrays of up to 4,096 bits in flops. Larger ones are
tiled from the platform's macros when ``ATL_SYNTH_MACROS`` is defined, which
only the synthesis script does. Each wrapper picks the macro shape with the
least total area.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Macros it can use
     - Port behaviour kept by the wrapper
   * - ``atl_ram_1r1w``
     - ``fakeregfile_128x64``, ``fakeregfile_64x64``, ``fakeregfile_32x46``
       (1R1W, bit mask)
     - read data held while ``rd_en`` is low, by a row of flops behind the
       macros
   * - ``atl_ram_1p``
     - ``fakeram_512x8``, ``fakeram7_256x32``, ``fakeram_256x64``,
       ``fakeram7_2048x39`` (one port, no mask)
     - read data held through idle and write cycles, by the same kind of
       flops

The macros leave their outputs undefined after a cycle without a read, and
the single-port macros also drive them on a write, so the wrappers add one
hold register of the word width. That costs 512 flops on each 512-bit data
RAM. A read and a write of the same word in one cycle return the old word,
as in the simulation model, which matches the platform's model of the
register files. The wrappers were checked against the simulation model with
a random test of 20,000 cycles at five shapes (576x10, 512x512, 100x70, 32x100
and a 1,024x11 single-port map), with macro models of our own that return X
when not read.

``atl_clock_gate`` becomes the library's integrated gate ``ICGx2_ASAP7_75t_R``
with ``test_en`` on its scan enable.

Results
-------

All figures come from ``make synth`` at the slow corner. Synthesis gives two
slacks. The first times the netlist against an estimate of the layout (wires,
clock tree and port buffers), which is the figure that synthesis builds
towards. The second, from ``report_checks``, takes ideal clocks and wires by
fan-out before any repair, so an undersized driver on a large net can make it
the more pessimistic of the two. Neither replaces a timed layout.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um²)
     - Clock gates
     - Slack by layout estimate (ps)
     - Worst slack by report_checks (ps)
     - Total negative slack (ps)
   * - requester
     - 410,294
     - 66,192
     - 79,119
     - 241
     - +36
     - +69.9
     - 0
   * - bridge
     - 531,390
     - 93,414
     - 101,185
     - 293
     - +19
     - +44.6
     - 0

By the layout estimate the latest path of both builds is an APB read, from
``apb_paddr`` or a register select flop to ``apb_prdata``. That path has only
600 ps of logic between the port budgets.

The requester build holds these macros.

.. list-table::
   :header-rows: 1

   * - Instance
     - Macro
     - Count
   * - ``u_rob.u_rd.u_data`` (read data, 512 x 512)
     - ``fakeregfile_128x64``
     - 32
   * - ``u_ingress.u_tx.u_queue``
     - ``fakeregfile_128x64``
     - 10
   * - ``u_ort.u_ctx``
     - ``fakeregfile_128x64``
     - 8
   * - ``u_rob.g_list[0..1].u_list.u_next``
     - ``fakeregfile_128x64``
     - 10
   * - ``u_ort.u_free``, ``u_rob.u_rd.u_free``, ``u_rob.u_rd.u_slot``
     - ``fakeregfile_128x64``
     - 12
   * - ``u_link.u_rx.u_vc1`` (two banks)
     - ``fakeregfile_32x46``
     - 28
   * - ``u_link.u_rx.u_vc0`` (two banks)
     - ``fakeregfile_32x46``
     - 2
   * - ``u_ingress.u_wbuf.u_data``
     - ``fakeregfile_32x46``
     - 13
   * - ``u_timeout.u_timer_ram``
     - ``fakeregfile_32x46``
     - 8
   * - ``u_ingress.u_pipe.u_map`` (1,024 x 11)
     - ``fakeram_512x8``
     - 4

In the requester build the VC 0 receive queue only keeps the fields that the
requester reads, so synthesis removes all but one tile of each bank.

The bridge build holds the same macros with both VC 0 receive banks in full
(32 tiles of ``fakeregfile_32x46``), and adds the completer's context RAM
(``u_completer.u_ctx``, two ``fakeregfile_128x64``) and its read data RAM
(``u_completer.u_data``, eight ``fakeregfile_64x64``). In all it has 74
``fakeregfile_128x64``, 81 ``fakeregfile_32x46``, 8 ``fakeregfile_64x64`` and
4 ``fakeram_512x8``.

Paths restructured for timing
-----------------------------

These structures were changed in the RTL because they missed the clock at
full size. Keep them in mind when editing the logic around them. Each slack
in the table is the ``report_checks`` figure of the ``make synth`` flow on the
RTL before the change.

.. list-table::
   :header-rows: 1

   * - Path
     - RTL
     - Change
   * - AXI AR and AW address to the aperture check
     - ``atl_ingress_pipe``, ``atl_ingress_wbuf``
     - AR and AW are registered at the port, and the 65-bit subtract of
       ``aperture_base`` is split at bit 32
   * - ``m_axi_rid`` and ``m_axi_bid`` to the slot lookup and ``rready``
     - ``atl_completer``
     - R and B pass through two-entry register slices, so ready comes from a
       flop and the lookup starts from the registered beat
   * - Ready-ID search in the reorder buffer lists
     - ``atl_rob_list``
     - Two-level search with registered group flags
   * - Inbound header address plus ``local_base`` to the completer's AR and AW
       queues
     - ``atl_completer`` (``local_address``)
     - The 64-bit add is split at bit 32 and the upper half is picked by the
       lower carry. It was a single carry chain at -148 ps.
   * - Release events to the free list's pending set (``pending_q``)
     - ``atl_ort_free``
     - The write enable comes from the five release valids instead of an OR
       over the 512 decoded bits. The path starts at ``rst_n``, which gates
       ready signals upstream, and was at -152 ps.
   * - ``rst_n`` through the link's TX lane readies to the ingress send, the
       write-data buffer's read enable and hold row, the free list's pending
       set and the table's link state
     - ``atl_link``
     - The TX side takes the registered ready (``ready_q``) in place of
       ``tl_ready``. The two differ only in the first cycle of a reset, whose
       effects the reset clears, and ``tl_ready`` at the port is still low in
       reset. It was at -197.7 ps (bridge) and -120.6 ps (requester).
   * - Free-slot search to the completer's timer stamps and drain sources
     - ``atl_completer_slots``
     - The slot for the next allocation is picked a cycle ahead and held in a
       register. The search skips the held slot, so its pick is still idle
       when it is used. It was at -76.8 ps.
   * - Round-robin pick to the clear of the free list's pending set
     - ``atl_ort_free``
     - The pick stays one-hot up to the clear, without the encode to a tag
       and the decode back. It was at -21.8 ps in the requester build.
   * - Free-list head to allocation, the generation read and the timeout
       engine
     - ``atl_ort_free``
     - The head tag and its valid come from a head register in front of the
       reset-time counter and the FIFO, and the init flag has a flop of its
       own. The select between the counter and the FIFO drove the head tag
       from a single small gate and was at -162.9 ps (requester) and -121.5
       ps (bridge) into the ingress pipeline.
   * - Allocation to the timeout engine's expired map (``expired_q``)
     - ``atl_timeout``
     - The timer forwarding selects are decoded in the read cycle, from a
       one-hot copy of the write slot. It was at -161.6 ps in the requester
       build.

After these changes no path from ``rst_n`` and none into the write-data
buffer, the completer or the free list's pending set is among the failing
endpoints of either build. Note that the ``rst_n`` paths had already met the
layout estimate, because the estimate starts port paths after the input
buffer and the clock tree rather than at the full 1,200 ps.

Remaining paths
---------------

No path misses the clock in either build, by the layout estimate or by
``report_checks``. The tightest paths by ``report_checks`` are listed below.

.. list-table::
   :header-rows: 1

   * - Build
     - Start
     - End
     - Slack (ps)
   * - requester
     - ``apb_paddr``
     - ``apb_prdata``
     - +69.9
   * - bridge
     - ``u_completer.u_r_slice.rd_ptr``
     - ``u_completer.u_lists`` list heads (``head_q``)
     - +44.6
   * - bridge
     - ``apb_paddr``
     - ``apb_prdata``
     - +46.8

Note that the ``report_checks`` figure moves by a few hundred picoseconds
with the sizing of a few large nets. Before the timeout engine registered the
inputs of its expired-map update, a run of the bridge build missed by
400.2 ps on paths from a destination bit of the allocation stage
(``u_ingress.u_pipe.s3``). That bit selects the health manager's 1,024-way
state read for the allocation-time check, and a single small inverter drove
the whole select net (about 740 ps). If that path comes back, the change that
removes it is to read the health state for allocation one stage earlier and
register it, with a way to catch a state change in the cycle between.

``rst_n`` has the full 1,200 ps input budget in the constraints, as any other
input, although in the SoC it comes from a reset synchronizer flop.

What was run and what was not
-----------------------------

Synthesis and timing of both builds at the slow corner were run with
``make synth``. Layout (``make pnr``), the fast corner, hold timing and the
equivalence check of the netlists against the RTL were not run. The netlists
were not simulated.
