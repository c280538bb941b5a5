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
     - 426,651
     - 66,316
     - 79,809
     - 242
     - +27
     - +158.4
     - 0
   * - bridge
     - 535,693
     - 93,508
     - 100,719
     - 294
     - +3
     - +93.8
     - 0

By the layout estimate the latest path of the requester build runs from the
response matcher's tag register (``u_rsp_match.s1_tag_q``) to a bank clock-gate
enable of the table state (``u_ort.u_state``), and that of the bridge build
from the ingress send head (``u_ingress.u_tx.head``) to the link's VC 0 credit
count (``u_link.u_tx.credit_vc0``). The APB outputs come from flops, so the
APB read path ends at a register.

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
   * - ``u_link.u_rx.u_vc1`` (two banks of 550 bits)
     - ``fakeregfile_32x46``
     - 24
   * - ``u_ingress.u_wbuf.u_data``
     - ``fakeregfile_32x46``
     - 13
   * - ``u_timeout.u_timer_ram``
     - ``fakeregfile_32x46``
     - 8
   * - ``u_ingress.u_pipe.u_map`` (1,024 x 11)
     - ``fakeram_512x8``
     - 4

Each receive queue keeps only the fields that its build reads. In the
requester build the VC 0 queue holds the first-beat flag alone, which fits in
flops, so it has no macro, and every tile of every queue has a reader. The
netlist therefore holds every macro of the reference, and the equivalence
check compares them all.

The bridge build holds the same macros, adds a VC 0 receive queue of two
banks of 681 bits (30 tiles of ``fakeregfile_32x46``), and adds the
completer's context RAM (``u_completer.u_ctx``, two ``fakeregfile_128x64``)
and its read data RAM (``u_completer.u_data``, eight ``fakeregfile_64x64``).
In all it has 74 ``fakeregfile_128x64``, 75 ``fakeregfile_32x46``, 8
``fakeregfile_64x64`` and 4 ``fakeram_512x8``.

Equivalence and netlist simulation
----------------------------------

Two targets sign off a netlist of each build. Both take the netlist named by
``NETLIST_requester`` or ``NETLIST_bridge``, which defaults to the output of
``make synth`` (``build/synth/<build>/<top>.v``), so the routed netlist can
be checked by setting the variable. The tools and their settings are listed
in ``tools/README.rst``.

``make equiv_<build>`` proves the netlist equal to the RTL of its build,
read with ``ATL_SYNTH_MACROS`` defined, so that the macros are compared at
their pins. Both designs are held in reset (``rst_n`` low) for four cycles of
``clk``, which reaches every unit through the registered reset, and are then
compared cycle by cycle. The proof therefore covers only
the states reachable after reset. It says nothing about a netlist that starts
from another power-up state, which is why the netlist simulation below starts
from X. Registers need not pair one to one, because synthesis removes unread
and constant registers and merges equal ones. The reference and the
intermediate stages that guide the proof are written by ``make synth``, which
therefore has to run first. An undecided result, or a run over the budget of
3,600 s (``EQCHECK_BUDGET_S``), fails the target.

Every macro tile has a reader in both builds, so the netlist holds every
macro of the reference and the whole reference is compared.

``make gls_<build>`` runs the netlist in the simulator with the ASAP7 RVT
cell models, without timing, and with our own models of the register-file
and RAM macros in ``dv/gls``. The macro models return X from the cycle after
any cycle without a read (and after a write for the single-port RAMs),
because the macros give no data then. A wrapper that used such data would
pass in RTL simulation and fail here. We checked this with a short testbench
on a copy of each wrapper changed to pass the macro output through without
its hold register, and the held data came out as X. The target runs two tests from
``dv/gls/test_gls.py`` in one simulation.

The first test starts from the simulator's four-state power-up, where every
flop and macro word is X. It drives every input to 0 except ``s_axi_rready``
and ``s_axi_bready`` (held at 1) and ``rst_n`` (held low for 10 cycles), then
releases reset and idles for 1,000 cycles. Every control output below must be
0 or 1 at the end of reset and at every cycle after it, and ``tl_ready`` must
rise. Any X or Z fails the test.

.. list-table::
   :header-rows: 1

   * - Interface
     - Control outputs checked
   * - AXI slave
     - ``s_axi_arready``, ``s_axi_awready``, ``s_axi_wready``,
       ``s_axi_rvalid``, ``s_axi_bvalid``
   * - AXI master (bridge build)
     - ``m_axi_arvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``,
       ``m_axi_rready``, ``m_axi_bready``
   * - Link
     - ``tl_tx_d_valid``, ``tl_tx_h_valid``, ``tl_rx_credit_vc0``,
       ``tl_rx_credit_vc1``, ``tl_ready``
   * - Power and registers
     - ``lp_req``, ``apb_pready``, ``apb_pslverr``, ``irq``

As a check of the check, the same sequence with ``rst_n`` held high left 11
of these outputs at X on the requester netlist, and the test failed as it
should.

The second test reuses the top-level environment of ``dv/tb`` and touches
only top-level ports, so it runs unchanged on a netlist. After the usual
bring-up over APB, the requester build takes 200 random reads and writes of
1 to 4 beats on 24 IDs and 16 destinations, with R and B backpressure. The
bridge build takes 120 such requests and 120 inbound reads and writes from
four far sources into local memory. Responses, data, counters and the tag
count are checked against the reference model in ``dv/model`` as in the RTL
tests.

Results on the netlists of ``make synth``.

.. list-table::
   :header-rows: 1

   * - Target
     - Netlist
     - Result
     - Run time
   * - ``equiv_requester``
     - synthesized, RTL with the registered reset and flopped ports
     - fails: not equivalent (exit 1), see below
     - 55 min (checker 3,319 s of a 3,600 s budget, 9.8 GB peak)
   * - ``equiv_bridge``
     - none
     - not run
     - none
   * - ``gls_requester``
     - synthesized, final RTL
     - both tests pass
     - 15 min
   * - ``gls_bridge``
     - synthesized, final RTL
     - both tests pass
     - 32 min

No routed netlist exists (see Layout), so neither target has been run on one.
The run times were taken on a shared machine under heavy load and include
compilation. The netlist simulation runs at about one to two clock cycles per
second, which is why the traffic tests are short.

The requester run reported the same single difference as the run on the
previous RTL, at ``wdata_in[63]`` of the first ``u_ort.u_ctx`` tile
(``g_row[0].g_col[0]``) in the first cycle after reset, and listed 1,500
registers of the RTL without a partner in the netlist. We replayed that cycle
in the simulator on the RTL (read with ``ATL_SYNTH_MACROS``, with the cell and
macro models) and on the netlist, with every input at 0 and ``rst_n`` low for
four cycles. In the RTL the tile's write enable is 0 and its write data bit 63
is X. That bit is address bit 63 of the ingress stage register ``s3.addr``,
which has no reset and is loaded only when a request advances, from
``s1.offset & addr_mask``. The mask keeps the bits below ``window_shift``,
which is at most 63, so bit 63 of the mask is always 0 and the register can
only ever load 0. Synthesis therefore gave it the power-up value 0 and
replaced it by a tie cell, and in the netlist the pin is 0 from the start.

Neither side is wrong. The tile is not written while the two differ, and
from the first allocation on both write 0. The check fails because, under
``mode: reset``, it compares a register that the RTL leaves at an unknown
power-up value with a constant that synthesis chose for it, and the 1,500
registers without a partner are of the same kind. Two changes would let such
a proof pass: synthesis could keep the power-up values (so every such
register stays and pairs with its RTL twin), or the check could accept the
power-up values that synthesis chose. Neither has been run. The same run also
left 418,106 compare points undecided when its budget ran out, so a proof of
the whole build within the budget is not in reach either way. The next step
is a proof unit by unit from a netlist that keeps the unit hierarchy.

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
       flop and the lookup starts from the registered beat. The R slice holds
       its head in a flop, so no read mux sits between the slice and the
       lookup
   * - Ready-ID search in the reorder buffer lists
     - ``atl_rob_list``
     - Two-level search with registered group flags
   * - Inbound header address plus ``local_base`` to the completer's AR and AW
       queues
     - ``atl_completer`` (``local_address``)
     - The 64-bit add is written out as a parallel-prefix (Kogge-Stone)
       adder. It was a single carry chain at -148 ps. An earlier fix split the
       add at bit 32, but synthesis merged the halves back into one chain,
       which was at -161.1 ps.
   * - APB address to the event counters and ``LOG_OVERFLOW`` (the counter
       clear)
     - ``atl_regs``
     - The address is registered in every cycle in which ``PSEL`` is high, so
       the decode in the first access cycle starts from a flop. The wait
       states are unchanged. It was at -234.6 ps in the bridge build.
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
     - ``u_ingress.u_tx.head``
     - ``u_ort.quarantined_count_q``
     - +158.4
   * - bridge
     - ``u_rob.g_list[0].u_list.cand_token``
     - ``u_rob.g_token_bank[2].at_head_bank`` (the head flags of the reorder buffer's token banks)
     - +93.8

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

Layout
------

Both builds are laid out whole, at full size, from the netlists that ``make
synth`` writes. ``make pnr`` synthesizes each build, runs the stock
OpenROAD-flow-scripts for ASAP7 from ``$(FLOW_HOME)`` on that netlist with
``syn/pnr/config.mk`` and the layout constraints ``syn/pnr/atl_layout.sdc``,
and then checks the finished layout. The tool that runs the flow is named in
``tools/README.rst``. The target runs outside CI.

We lay out the full sizes rather than reduce the parameters or split the
design by units. The requester build (about 500,000 cells once placed, and
127 macros) goes from netlist to global routing in 10 to 30 minutes on eight
threads of a shared machine, so a whole build fits in one run. The sizes are
localparams of ``atl_pkg``, so a reduced layout would need its own package.

Each run starts from an empty folder ``build/pnr/<build>``. The routed
netlist is copied to ``build/pnr/<build>/<top>.v``, which the Makefile names
``PNR_NETLIST_<build>`` for the equivalence check and the netlist simulation.
The flow's own results, reports and logs sit below that folder, and the
figures are kept in ``summary.txt``. To lay out a netlist that is already
there without synthesizing it again, run ``make layout_requester`` (or
``layout_bridge``), which runs the layout and its sign-off check alone.

Settings
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``CORNERS``
     - ``WC BC``
     - Setup and hold are signed off at the slow (0.63 V, 100 C) and the fast
       (0.77 V, 25 C) corner. ``WC_LIB_FILES`` and ``BC_LIB_FILES`` add the
       macro libraries to the cell libraries of each corner.
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - ``fakeregfile_128x64``, ``fakeregfile_64x64``, ``fakeregfile_32x46``,
       ``fakeram_512x8``
     - The macros that the RAM wrappers pick in either build.
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - The platform has abstracts of these macros but no GDS.
   * - ``CORE_UTILIZATION``
     - 30 %
     - A core of about 520 um square for the requester build. At 45 % hold
       repair found the rows too full for 920 of its fixes, and at 35 % global
       routing of the current netlist overflowed at the macro bands.
   * - ``CORE_MARGIN``
     - 10 um
     - The macros line the core edges, so the port buses (512-bit AXI and
       link data among them) get a ring outside them in which to spread
       before they cross a macro band.
   * - ``PLACE_DENSITY``
     - 0.55
     - Counted with the padding below, so cells fill about 38 % of the
       rows locally, which leaves room for hold buffers next to their ends.
   * - ``CELL_PAD_IN_SITES_GLOBAL_PLACEMENT``
     - 2
     - Spreads small cells, such as the inverters and and-or gates of wide
       selects, more than large ones.
   * - ``GLOBAL_PLACEMENT_ARGS``
     - ``-routability_target_rc_metric 0.7``
       ``-routability_max_inflation_ratio 5``
     - Global placement swells cells until the busiest 1 % of the routing
       grid is at 70 % of its capacity, rather than 100 %. Without this a
       wide select leaves one hot spot about 40 um square that global
       routing could not clear at any density we tried.
   * - ``MACRO_PLACE_HALO``
     - 4 um by 4 um
     - The macros block M1 to M4 and have their pins on one side. The macro
       placer puts them along the core edges, back to back in pairs, so the
       halo is the channel in front of each pin side (4 um, or about 4.9 um
       between two pin sides that face each other).
   * - ``NUM_CORES``
     - every core (``nproc``)
     - Most steps after placement use them. Global placement and the clock
       tree still run close to one thread.

Note that each macro has a single Liberty file, so the macros have the same
timing at both corners.

Constraints
~~~~~~~~~~~

The layout keeps the budgets of synthesis: a 3,000 ps clock on ``clk``, and
on every other port, ``rst_n`` included, a max delay of 1,200 ps and a min
delay of 0. ``rst_n`` is timed from the start like any other input, because
it now loads only the reset register at the top.

The one difference from ``syn/atl.sdc`` is the clock of the port delays.
They are given on a virtual clock, ``clk_ports``, with the period of
``clk``. A hook after the floorplan has the router align its latency with
the arrival of our clock tree from then on (the early latency with the
soonest arrival at a register), as if the neighbours' flops were on a tree
like ours. The hook lives in ``tools/``, because the command is the router's
own. Against an ideal clock every input path carries the whole insertion
delay of the tree (about 520 to 620 ps in the requester build) as a hold
miss, and every output loses it from its setup budget.

Sign-off check
~~~~~~~~~~~~~~

After extraction a second hook (``syn/pnr/signoff.tcl``) writes the worst
setup and hold end at each corner, counts the signal nets with two or more
pins and no wire, lists every port with its direction, and has the timer
write its constraints back out. ``syn/pnr/pnr_report.py`` reads these
reports and the router's DRC count and prints the figures. A layout passes
when every net is routed, the router leaves no DRC violation, neither corner
has negative setup or hold slack, and every port except the clock has both a
min and a max delay of its own direction (input delays on inputs, output
delays on outputs). The script fails on a missing report or a value or
constraint line it cannot read, and ``make pnr`` fails with it.

Results
~~~~~~~

No layout has been routed yet, so there are no sign-off figures. We tried
three floorplans on the requester build, all on the netlist of the RTL
before the reset was registered at the top. That netlist still has paths
from ``rst_n`` to the readies and credits and a path from ``s_axi_awvalid``
to ``s_axi_wready``, so its worst setup and hold ends are ports that the
current RTL drives from flops. We judged the floorplans by the overflow of
global routing, the room that hold repair found, and the paths between
registers.

.. list-table::
   :header-rows: 1

   * - Run
     - A
     - B
     - C
   * - ``PLACE_DENSITY``
     - 0.45
     - 0.55
     - 0.55
   * - ``CELL_PAD_IN_SITES_GLOBAL_PLACEMENT``
     - 0
     - 2
     - 2
   * - ``GLOBAL_PLACEMENT_ARGS``
     - none
     - none
     - ``-routability_target_rc_metric 0.8``
       ``-routability_max_inflation_ratio 5``
   * - Cells after placement
     - 501,413
     - 500,700
     - 501,382
   * - Cells after the clock tree (hold buffers)
     - 529,953 (28,281)
     - 532,687 (30,797)
     - 557,163 (53,843)
   * - Utilisation after the clock tree
     - 38.4 %
     - 38.6 %
     - 39.6 %
   * - Hold fixes short of room
     - 156
     - 0
     - 0
   * - Register to register after the clock tree, setup and hold (ps)
     - +305.3, +16.9
     - +232.8, +11.1
     - +434.1, +1.2
   * - Worst setup and hold after the clock tree (ps)
     - -189.3, -119.6
     - -76.4, -164.2
     - -277.5, -309.6
   * - Global routing overflow (tracks on gcell edges)
     - 1,506 on 1,468
     - 2,077 on 2,012
     - 170 on 167
   * - Tightest gcell against what detailed routing can fill
     - 108 %
     - 109 %
     - 105 %
   * - Wire length after global routing (m)
     - 5.71
     - 6.08
     - 6.27
   * - Peak memory of one step (GB)
     - 4.8
     - 4.9
     - 5.5

Every run used a core of 35 % (481 um square) and 4 um halos. The slacks
are the worst over both corners with estimated parasitics. The worst ends
after the clock tree are all ports of the old netlist (``tl_tx_h_valid``,
``tl_rx_credit_vc1[1]`` and ``s_axi_wready``). After global routing and its
repair, run B had five setup ends failing (worst -19.8 ps) and two hold ends
(``s_axi_wready``, worst -255.6 ps), all of them such ports.

In every run the overflow sat almost wholly in one area about 40 um square
(1,198 of 1,506 tracks in run A and 1,674 of 2,077 in run B), filled with
about a thousand ``OA332x1`` and several hundred small and-or gates and
inverters of a wide select. Spreading the cells more (run A against the
earlier 45 % core and density of 0.60, which gave 484 tracks) or padding them
(run B) did not clear it. The gcells over capacity still had free tracks,
because global routing keeps 25 % of every layer in reserve. Run C asks
global placement to swell the cells of crowded areas until the busiest 1 %
of the grid is at 80 % of capacity. That took the overflow down to 170
tracks, and the share of the die above capacity from 0.8 % to under 0.1 %.
What is left lies in the bands of macros at the core edges, mostly on M6
above them.

The lower density did what it was meant to for hold. At 45 % and 0.60 hold
repair had found the rows too full for 920 fixes, in run A for 156, and in
run B for none. After global routing run B had only the two port ends above
failing hold.

A fourth run took run C's settings with 6 um halos and a routing target of
70 %, to widen the channels at the macro bands. The wider halos left 162,459
um² of rows against 185,509 um² with 4 um halos, and hold repair after the
clock tree found the rows too full for 451 fixes. We stopped that run before
global routing and keep 4 um halos.

.. list-table::
   :header-rows: 1

   * - Step
     - Run A (min:s)
     - Run B (min:s)
     - Run C (min:s)
   * - Floorplan, macro placement, taps and power grid
     - 1:34
     - 0:37
     - 0:34
   * - Global placement (with the pins)
     - 10:51
     - 1:59
     - 2:05
   * - Repair after placement and detailed placement
     - 3:23
     - 0:56
     - 0:54
   * - Clock tree and its repair
     - 13:02
     - 5:10
     - 14:34
   * - Global routing, first pass
     - 0:35
     - 0:16
     - 0:24

The machine was shared and heavily loaded during runs A and C, which is why
the same steps took two to five times as long as in run B. The clock tree
step is mostly setup and hold repair. No step used more than 5.5 GB.

The spread cells cost clock tree and hold buffers. The tree reached the
registers at 516 to 623 ps in run A and at 731 to 831 ps in run C, and hold
repair added 53,843 buffers in run C against 28,281 in run A. Paths between
registers still met setup and hold in every run after the clock tree, with
the least hold margin (+1.2 ps in run C) at the write ports of the read data
macros. Note that run C also showed an input path failing setup by 34.4 ps
after the clock tree (``s_axi_rready`` to ``u_rob.inflight_q``), and such
paths from inputs to registers remain in the current RTL.

Runs on the current RTL
~~~~~~~~~~~~~~~~~~~~~~~

Two layouts of the requester build were run on netlists of the RTL with the
registered reset and flopped ports, with ``make layout_requester``. Neither
passed, and the bridge build was not laid out.

.. list-table::
   :header-rows: 1

   * - Figure
     - First run
     - Second run
   * - Core utilisation, core margin, routability target
     - 35 %, 2 um, 80 %
     - 30 %, 10 um, 70 %
   * - Hold buffers after the clock tree
     - 39,203
     - 31,941
   * - Global routing overflow (tracks on gcell edges)
     - 2,018 on 1,927
     - 937 on 877
   * - End of the run
     - global routing stopped on congestion after its repair left an overflow
       of 30,726
     - detailed routing ended after six iterations with 7,555 violations
       (2,584 at the fifth) and unrouted nets
   * - Setup and hold after global routing, worst over both corners (ps)
     - none
     - +315.2 and -6.0 (total -36.8)
   * - Cells after global routing (macros)
     - none
     - 568,031 (121)

In the first run the overflow lay in a band about 17 um wide along the left
core edge, where the macros line the edge and the wide port buses
(``s_axi_wdata`` among them) cross it on M5 to M7. The second run widened
the margin and the core and lowered the routability target. That halved the
overflow, and global routing and its repair finished, but detailed routing
did not converge. After global routing the worst hold end ran from
``s_axi_wdata[50]`` to a write data pin of the write buffer's macros, which
has only the wire between them against a min delay of 0. The detailed
router's violations were almost all on M4 (metal spacing, end-of-line
rules, shorts and corner spacing), and it left 200 opens. No
layout was extracted, so there are no sign-off figures at either corner.

What was run and what was not
-----------------------------

Synthesis and timing of both builds at the slow corner were run with
``make synth`` on the current RTL, and the figures above come from that run.
The layout of the requester build was run twice on the current RTL, to global
routing and to detailed routing, and missed both times. The bridge build was
not laid out on the current RTL. No routed netlist exists, so neither the
equivalence check nor the netlist simulation has been run on one.
``make equiv_requester`` was run on the synthesized netlist and ended with the
difference explained above, and ``make equiv_bridge`` was not run. The
netlist simulation of both synthesized netlists is given in the section on
equivalence and netlist simulation.
