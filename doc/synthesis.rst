Synthesis and timing
====================

Both builds are synthesized at full size (512 tags, 512-bit data, 1,024
destinations) for ASAP7 at the slow corner, with one 333 MHz clock on ``clk``.
``make synth`` runs it and leaves the netlists and reports in
``build/synth/requester`` and ``build/synth/bridge``. The tools behind the
target and the reports it writes are described in the tool flow notes
(Tool flow, Synthesis).

Unit hierarchy
--------------

Each build is far larger than a block that can be laid out whole (about
420,000 cells in the requester build and 530,000 in the bridge build), so the
netlist keeps the units as modules, and each unit is laid out and proved equal
to its RTL on its own. The units are ``atl_ingress``, ``atl_ort``,
``atl_timeout``, ``atl_health``, ``atl_rsp_match``, ``atl_rob``, ``atl_link``
and ``atl_regs``, and ``atl_completer`` in the bridge build. Everything below
a unit (RAM wrappers, FIFOs, clock gates, sub-units) is flattened into it, and
``atl_core`` and the interfaces are flattened into the top module, which then
holds only the reset register (``atl_reset``) and a few gates and tie cells.

A unit module keeps the ports of its RTL. An interface port becomes one port
for each member of its modport, named after the interface port and the member
(``axi.awaddr``, ``tbl.req_valid``), and no logic or constant crosses a unit
border. Synthesis still builds each unit where it stands, with the timing of
the whole build, so the two builds give different netlists of the same unit.

After synthesis the netlist is also written as JSON, and
``syn/netlist_units.py`` takes the modules, the port directions of every cell
and the nets of the top from it. The target fails if a module other than the
top and the units holds a cell, if a unit is missing, placed more than once
or holds another module, or if a cell belongs to no library. The script
writes each unit module alone to ``build/synth/<build>/units/<unit>.v``,
which is the netlist that the layout of that unit reads (its design name is
the module name, the same in both builds), and the top module alone beside
them. It also writes ``unit_nets.tsv``, which gives the drivers and readers
of every net that reaches a unit. Each unit netlist is then timed alone,
which also counts its cells, registers, macros and clock gates, and the
target prints these in ``units.txt`` with the totals of the whole build.
``make synth`` ends by comparing the unit modules of the two builds.

Constraints
-----------

``syn/atl.sdc`` holds the constraints of a whole build. It declares a 3,000 ps clock
on ``clk`` and puts a max delay of 1,200 ps (40% of the period) and a min
delay of 0 on every other input and on every output. The neighbours (AXI
fabric, APB bus and link layer) run on the same clock, so their own logic
takes up to 40% of the cycle and ours gets the rest. ``rst_n`` is an ordinary
synchronous input and is timed like the others. There are no timing
exceptions.

Note that a path from an input port straight to an output port has only 600
ps of logic under these budgets. The budgets of the ports of a unit laid out
alone are described under Port budgets of the units.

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
     - 413,945
     - 67,643
     - 79,091
     - 242
     - +9
     - +90.8
     - 0
   * - bridge
     - 523,782
     - 94,798
     - 99,987
     - 294
     - +30
     - +145.6
     - 0

By the layout estimate the latest path of the requester build runs from the
ingress's send queue head (``u_ingress/u_tx.head``) to the VC 0 credit
count of the link interface (``u_link/u_tx.credit_vc0``), and that of the
bridge build from the response matcher's tag register
(``u_rsp_match/s1_tag_q``) to a bank clock-gate enable of the table state
(``u_ort/u_state``). Both cross two units and meet the clock. By ideal clocks
the worst ends of the bridge build are the completer's AR and AW slices,
behind the local base address add from the register block. With the
hierarchy kept, synthesis built the completer's free-slot
search over 256 slots as one priority chain, which missed by 439.8 ps. The
search now runs in two levels, the first free slot of each group of 16 and
then the first group with one, and the bridge figures above come from the
run after that change. The APB outputs come from flops, so the APB read path
ends at a register. No path runs from an input port to an output port in
either build.

Before and after the shared modules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register slice, the gated flop bank, the shared read stage, the named
header fields and the removal of registers that could only hold a constant
changed the size of both builds as below. The earlier figures come from
``make synth`` on the RTL before those changes, synthesized flat. The later
ones come from ``make synth`` on the RTL right after them, with the units kept as
modules and the power-up values of registers without a reset kept, which
adds about 200 registers to each build (see Equivalence and netlist
simulation).

.. list-table::
   :header-rows: 1

   * - Build
     - Cells before
     - Registers before
     - Cells after
     - Registers after
   * - requester
     - 426,838
     - 66,316
     - 419,350
     - 67,717
   * - bridge
     - 537,005
     - 93,506
     - 531,959
     - 94,872

The units hold these cells. The top module of each build holds the reset
register and its copies (9 flops in the requester build and 10 in the bridge
build) with 12 other cells.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells (requester)
     - Registers (requester)
     - Macros (requester)
     - Cells (bridge)
     - Registers (bridge)
     - Macros (bridge)
   * - ``atl_ingress``
     - 21,147
     - 4,191
     - 27
     - 20,825
     - 4,191
     - 27
   * - ``atl_ort``
     - 47,946
     - 5,073
     - 12
     - 46,713
     - 5,073
     - 12
   * - ``atl_timeout``
     - 77,726
     - 11,820
     - 8
     - 77,340
     - 11,820
     - 8
   * - ``atl_health``
     - 78,862
     - 8,396
     - 0
     - 77,846
     - 8,396
     - 0
   * - ``atl_rsp_match``
     - 3,477
     - 1,120
     - 0
     - 3,473
     - 1,120
     - 0
   * - ``atl_rob``
     - 163,603
     - 31,866
     - 50
     - 160,726
     - 31,866
     - 50
   * - ``atl_link``
     - 11,485
     - 3,169
     - 24
     - 21,074
     - 5,870
     - 54
   * - ``atl_regs``
     - 9,678
     - 1,999
     - 0
     - 9,722
     - 1,999
     - 0
   * - ``atl_completer``
     - none
     - none
     - none
     - 106,041
     - 24,453
     - 10

No unit netlist is the same in both builds. Every unit but the link and the
completer has the same RTL and registers in both, but each is built with the
timing of its own build, so its gates differ (by 10 cells in the matcher and by
about 1,000 in the timeout engine). The link differs in its RTL as well,
because the bridge build adds the inbound queue of VC 0 (30 macros). Each unit
therefore has its own layout and its own equivalence check in each build.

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

Two targets sign off the netlist of each build. ``make equiv_<build>`` proves
each unit module of the netlist equal to the RTL of that unit, and the top
module equal to the RTL of the top with the units as boxes, and ``make
gls_<build>`` simulates the whole netlist. Both take the netlist named by
``NETLIST_requester`` or ``NETLIST_bridge``, which defaults to the output of
``make synth`` (``build/synth/<build>/<top>.v``). For the equivalence check
the variable may also name one netlist per unit, with ``%`` in place of the
unit name, which is how the routed units are checked, for example
``make equiv_requester NETLIST_requester='build/pnr/requester/%/%.v'``. The
top module then comes from ``make synth``, because the layout keeps it as it
is. Each unit (and the top) can also be checked alone with
``make equiv_<build>_<unit>``, which is what ``make equiv_<build>`` runs.

The reference of a unit is the unit alone, as its own top, read from the
file list of the build with ``ATL_SYNTH_MACROS`` defined, so that the macros
are compared at their pins, and with the parameters that the build gives it
(the link takes ``HAS_COMPLETER`` from the build). ``make synth`` writes the
references beside the netlist, so they always come from the RTL that was
synthesized. Both designs are held in reset (``rst_n`` of the unit low) for
four cycles of ``clk`` and are then compared cycle by cycle with every input
free. The proof therefore covers only the states reachable after reset. It
says nothing about a netlist that starts from another power-up state, which
is why the netlist simulation below starts from X. Registers need not pair
one to one, because synthesis removes unread and constant registers and
merges equal ones.

Each unit is a job of its own with a budget of 3,600 s (``EQUIV_BUDGET_S``).
A difference, an undecided point or a run over the budget fails the unit,
and the target fails if any unit fails. Every unit is run even after a
failure, and the target ends with one line for each. A unit of the bridge
build whose netlist and reference are the same as those of a unit that
passed in the requester build is not checked twice. No unit is such a unit
today (see Results).

The inputs of a unit are free in the proof, whereas in the build they come
from the other units, so each proof holds for the unit in any surroundings.
That is possible because synthesis lets no logic or constant cross a unit
border. The check of the top module covers the reset register, its copies
and the tie cells, with every unit a box whose pins are compared, so the
unit proofs and the top proof together cover every cell of the netlist.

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

Results of the equivalence check on the routed netlists of the unit layouts of this candidate (the last layout of each unit, see the layout notes), one unit at a time with ``make equiv_run_<build>_<unit> NETLIST_<build>=build/pnr/<build>/%/%.v`` as its layout finished, with ``EQUIV_THREADS=2`` and several jobs at once on a machine shared with the layouts. The top module is the one of ``make synth``, with the units as boxes. The references are those of ``make synth`` on this RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - Requester build
     - Run time, peak memory
     - Bridge build
     - Run time, peak memory
   * - ``atl_ingress``
     - equivalent
     - 139 s, 0.2 GB
     - equivalent
     - 148 s, 0.2 GB
   * - ``atl_ort``
     - equivalent
     - 1,704 s, 1.3 GB
     - equivalent
     - 1,766 s, 1.4 GB
   * - ``atl_timeout``
     - equivalent
     - 507 s, 1.2 GB
     - equivalent
     - 418 s, 1.1 GB
   * - ``atl_health``
     - equivalent
     - 633 s, 1.1 GB
     - equivalent
     - 643 s, 1.0 GB
   * - ``atl_rsp_match``
     - equivalent
     - 2 s, 0.1 GB
     - equivalent
     - 2 s, 0.1 GB
   * - ``atl_rob``
     - equivalent
     - 1,970 s, 1.8 GB
     - equivalent
     - 1,682 s, 2.1 GB
   * - ``atl_link``
     - equivalent
     - 10 s, 0.1 GB
     - equivalent
     - 23 s, 0.2 GB
   * - ``atl_regs``
     - equivalent
     - 9 s, 0.2 GB
     - equivalent
     - 8 s, 0.1 GB
   * - ``atl_completer``
     - none
     - none
     - equivalent
     - 969 s, 0.9 GB
   * - top module (units as boxes)
     - equivalent
     - 2 s, 0.1 GB
     - equivalent
     - 3 s, 0.1 GB

The reorder buffer was also checked on the synthesized netlists of ``make synth`` (``make equiv_run_<build>_atl_rob NETLIST_<build>=build/synth/<build>/units/%.v``, ``EQUIV_THREADS=3``): equivalent in 478 s in the requester build and in 1,121 s in the bridge build, 2.6 GB each. On the RTL before this candidate its check in the requester build had ended without an answer after 2,824 s. That RTL read the buffer's 576-entry token arrays with 10-bit tokens, so a read past the end was undefined, and the reference held X there. Every such read now selects the 512 tag entries by a tag's 9 bits or the 64 local entries by a local token's 6 bits, and synthesis lint no longer finds a read that can pass the end of an array.

The reduced-size layout of the requester build's ingress was checked with ``make equiv_reduced_requester_atl_ingress`` on its routed netlist: equivalent, 37 s, 0.3 GB. The reduced-size layout of the bridge build's reorder buffer passed ``make equiv_reduced_bridge_atl_rob`` on its routed netlist: equivalent, 1,054 s, 1.2 GB. On the RTL before this candidate, the synthesized netlist at that size had ended without an answer after 1,945 s.

``make gls_requester`` and ``make gls_bridge`` pass on the netlists of
``make synth`` of this candidate, both tests in each build (187 s and 330 s
of simulator run time on a loaded machine). ``make gls_routed_requester``
and ``make gls_routed_bridge`` pass the same tests on the builds stitched
from the routed units (270 s and 330 s).

A first run of the requester units, on a netlist synthesized before
synthesis kept the power-up values of registers without a reset, found one
difference. The ingress unit differed at bit 19
of the write data of a tile of its send queue
(``u_tx.u_queue.u_ram.g_macro.g_row[0].g_col[1]``) in the first cycle after
reset, and the check named four registers of the RTL without a partner in
the netlist: ``u_pipe.s2.addr[63]``, ``u_pipe.s3.addr[63]`` and
``u_pipe.s3.code[3:2]``. We replayed that cycle in the simulator. The RTL of
the requester build, started from X with every input at 0 and reset for eight
cycles, shows the tile's write enable at 0 and that write data bit at X, and
all four registers at X. The ingress unit netlist, with every input at 0 and
reset for four cycles, drives the pin from a tie cell to 0. None of these
registers has a reset, and each can only ever load 0: the address bits are
masked by a window of at most 63 bits, and the error codes that the third
stage can hold are all below 4. Synthesis therefore gave them the power-up
value 0 and replaced them by a constant. The tile is not written while the two
differ, so neither side is wrong, but a proof from reset compares
a register that the RTL leaves at an unknown power-up value with the value
that synthesis chose.

We fixed this in synthesis rather than in the check. Synthesis now keeps the
power-up value of every register without a reset, so the four registers stay
in the netlist and pair with their RTL twins, at a cost of 880 cells, 210 registers and no area (the requester
build went from 428,974 to 429,854 cells), and the ingress unit then passed.
Resetting these registers, or dropping the bits that can only be 0, in the RTL
would remove the cause.

No routed netlist has been checked yet. A routed netlist holds tap, filler and
decap cells, which have no pins and no Liberty model. The check drops them
when the netlist holds any. We tried this on the register unit with such cells
added, and it passed.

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

Both builds meet the clock by the layout estimate and by ``report_checks``.
The latest paths by the estimate cross two units (see Results). The worst
bridge endpoints by ``report_checks`` are the completer's AR and AW address
registers, fed by the local base register of the register block through the
completer's address add.

.. list-table::
   :header-rows: 1

   * - Build
     - Start
     - End
     - Slack (ps)
   * - requester
     - ``u_rob/link_tag_q``
     - ``u_rob/g_list[1].u_list.prio_any_q``
     - +90.8
   * - bridge
     - ``u_regs/local_base_q``
     - ``u_completer/u_ar_slice.data_q``
     - +145.6

The free-slot search of ``atl_completer_slots`` picks the lowest idle slot of
256 that is not the held pick. Written as one loop over every slot, synthesis
built it as a chain of about 70 and-or gates once the completer was kept as a
module, and it missed by 439.8 ps. It now finds the first idle slot of each
group of 16 and then the first group that has one.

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

Port budgets of the units
-------------------------

Each unit is laid out alone, so its ports need delays of their own.
``syn/unit_budgets.sdc`` holds them. Given the unit's module name, the clock
of the port delays and the period, it sets the delays of every port of that
unit. Every port gets a min delay of 0, and the max delays follow these
rules. The figures of this section come from ``make synth`` on the current
RTL.

.. list-table::
   :header-rows: 1

   * - Port
     - Max delay outside the unit
   * - a port of the block (by name, for example ``axi.*`` of the ingress and
       the reorder buffer, ``tl_*`` and ``lk_*`` of the link, ``apb_*`` of
       the registers, ``m_axi.*`` of the completer)
     - 40% of the period, as in ``syn/atl.sdc``
   * - ``rst_n`` and ``port_en``, from the reset register of the top
     - 20%, because the top sends them from flops
   * - a port between two units
     - 50%, so the driver's output delay and the receiver's input delay add
       up to one period
   * - a port of an interface in the table of uneven splits
     - the split given there, the same row for both sides

``make synth`` checks the port names of the block against the netlist. A
unit port that the list names must reach a port of the block, and every unit
port that reaches one must be named, except the completer's ``m_axi.buser``
and ``m_axi.ruser``, which the bridge top ties to 0. No unit output drives
both a port of the block and another unit.

The splits come from timing each unit netlist alone at the slow corner.
For every port we measure the unit's own share of a path: from the clock edge
to an output, or from an input to the register that captures it, with its
setup. Nets of more than 64 readers count as ideal there, because synthesis
leaves their buffer trees to the layout. A crossing then takes the latest
arrival at the driver's port and the latest need behind the receiver's port,
each followed through any unit that passes the signal straight on, with 200
ps added to every such path through a unit. The layout needs that room: hold
repair pads a path through a unit to at least the spread of the clock tree,
because every port has a min delay of 0. A crossing that no path through a
unit touches is split 50/50 where both sides fit, and otherwise so that both
sides keep the same margin, in steps of 5%. A crossing on a path through a
unit is split at the middle of its window, between the latest arrival and the
latest time that leaves the rest of the path its delay, to 0.5%. From one
crossing to the next the window moves by at least the delay of the unit
between them, so every unit on such a path keeps its delay and the room
between its input and output delays. Paths straight through a unit are what
make most splits uneven, because under 50/50 such a path gets no time at
all. The longest of them are listed below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst path through the unit
     - Delay, requester (ps)
     - Delay, bridge (ps)
   * - ``atl_ort``
     - ``rsp.evt_tag`` to ``log_lost`` (the table answers a tag in the same
       cycle)
     - 1,522
     - 1,502
   * - ``atl_health``
     - ``lookup1.dest`` to ``lookup1.state``, ``hcmd.rd_dest`` to
       ``hcmd.rd_strikes``
     - 943
     - 1,019
   * - ``atl_timeout``
     - ``tagstate.live`` to ``abort_rd.valid`` and ``abort_wr.valid``
     - 553
     - 517
   * - ``atl_ingress``
     - ``rob.rsv_avail`` to ``rob.append_token``
     - 452
     - 400
   * - ``atl_link``
     - ``req_data.beats_m1`` or ``cpl_data.beats_m1`` to ``req_data.ready``
     - 160
     - 251
   * - ``atl_rsp_match``
     - ``rsp.ctx_steal`` to ``rsp.ctx_rd_en``
     - 234
     - 227
   * - ``atl_completer``
     - ``inb.hdr`` to ``inb.ready``
     - none
     - 227

The table of uneven splits holds 103 interfaces of the 196 in the requester
build and 219 in the bridge build. Each row gives the driver's share, which is
the receiver's input delay, and its reason. In 7 rows the driver sends from
flops into deep logic at the receiver, for example ``cfg`` from the registers
into the ingress aperture subtract (10/90). In one row the driver's logic is
deep and the receiver registers the signal (the completer's event pulses,
77/23). The other 95 rows lie on paths through a unit or end at a port that
such a path reaches, such as the table's same-cycle answer to
``tx.req_tag`` on its way from the ingress to the reorder buffer, or the send
handshake between the link, the ingress and the table. The splits fit both
builds.

The crossings with the least room are the configuration into the
completer's local address add (113 ps at the registers and 2,627 ps in the completer, 2,740 ps
together), the inbound header into the same add (2,720 ps), both in the
bridge build, the configuration into the ingress aperture check (2,570 ps in
the requester build) and the completer's event pulses into the counters of
the registers (2,525 ps). The first two leave 260 ps to 280 ps for the wire
between the two units, which the layout may not meet. No crossing misses the
period at synthesis. ``make synth`` writes the crossings of each build with
both shares to ``build/synth/<build>/crossings.txt``.

``make synth`` times every unit netlist alone under these budgets and writes
the worst and total negative slack of each unit to
``build/synth/<build>/budgets.txt``. In the last run every unit of the
requester build met its budgets. In the bridge build the table, the timeout
engine and the completer missed by a few picoseconds to 33 ps, which is
within the run-to-run movement of these figures.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack under the budgets, requester (ps)
     - Worst slack under the budgets, bridge (ps)
   * - ``atl_ingress``, ``atl_health``, ``atl_rsp_match``, ``atl_rob``,
       ``atl_link``, ``atl_regs``
     - no negative slack
     - no negative slack
   * - ``atl_ort``
     - no negative slack
     - -9.1
   * - ``atl_timeout``
     - no negative slack
     - -32.9
   * - ``atl_completer``
     - none
     - -6.1

These figures take ideal clocks and no wires between the units. The layout
of each unit is what signs its budgets off.

Units at reduced size
---------------------

A unit whose layout misses twice at full size is laid out at a reduced size.
We synthesize it alone, as the top, and override some of its own parameters
at synthesis, so the package and the RTL stay as they are.
``REDUCED_PARAMS_<unit>`` in the Makefile holds the overrides, which come on
top of the parameters that the build gives the unit. The run reads the layout
constraints with the unit as the design, so the ports get the budgets that
the unit's layout uses at full size (40% of the period at a port of the
block, the table of splits between units, 20% on ``rst_n`` and
``port_en``).

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
     - Output
   * - ``synth_reduced_<build>_<unit>``
     - synthesizes the unit alone at the reduced size, times it alone and
       counts its cells, and writes its reference for the equivalence check
       with the same parameters
     - ``build/synth/<build>/reduced/<unit>/<unit>.v``, ``units.txt`` and
       ``reference/``
   * - ``layout_reduced_<build>_<unit>``
     - lays out that netlist with the layout configuration of every unit
     - ``build/pnr/<build>/<unit>_reduced``
   * - ``equiv_reduced_<build>_<unit>``
     - proves that netlist, or the one named by ``REDUCED_NETLIST``, equal to
       the reference
     - ``build/equiv/<build>/<unit>_reduced``

For example, the routed reorder buffer at reduced size is checked with
``make equiv_reduced_requester_atl_rob
REDUCED_NETLIST=build/pnr/requester/atl_rob_reduced/atl_rob.v``, and another
size is tried with ``make synth_reduced_requester_atl_rob
REDUCED_PARAMS_atl_rob='NUM_SLOTS=128'``.

The reorder buffer is the likely first user, with 50 register-file macros at
full size. Its macros follow ``NUM_SLOTS`` and ``NUM_TAGS``, because every
RAM of more than 4,096 bits is tiled from macros (see Memories and clock
gates) and everything smaller stays in flops.

.. list-table::
   :header-rows: 1

   * - RAM
     - Words x bits
     - Full size
     - ``NUM_SLOTS=128``
     - ``NUM_TAGS=128 NUM_SLOTS=128``
   * - read data (``u_data``)
     - ``NUM_SLOTS`` x 512
     - 32
     - 8
     - 8
   * - slot of each beat (``u_slot``)
     - ``NUM_TAGS`` x 4 slot numbers
     - 4
     - 4
     - flops (128 x 28)
   * - next token of each list, read and write (``u_next``, two)
     - 9/8 ``NUM_TAGS`` x token
     - 10
     - 10
     - flops (144 x 8)
   * - free slots (``u_free``)
     - ``NUM_SLOTS`` x slot number
     - 4
     - flops (128 x 7)
     - flops
   * - total macros
     -
     - 50
     - 22
     - 8

The Makefile sets ``NUM_TAGS=128 NUM_SLOTS=128``. ``ID_W`` and ``DATA_W``
are left alone. Most of the buffer's flops are the lists and state of its
256 IDs, which ``ID_W`` sets, and the data path width is that of the AXI
port. Note that ``NUM_TAGS`` is also a parameter of the interfaces, and an
interface port of the top keeps the widths of the interface's defaults.
With ``NUM_TAGS=128`` the buffer's tag and token ports therefore stay as
wide as at full size, and the buffer reads only their low bits.

.. list-table::
   :header-rows: 1

   * - ``atl_rob`` of the requester build
     - Cells
     - Registers
     - Macros
     - Clock gates
     - Area (um²)
   * - full size (``make synth``)
     - 169,576
     - 31,940
     - 50
     - 50
     - 37,364
   * - ``NUM_SLOTS=128``
     - 175,166
     - 32,800
     - 22
     - 50
     - 30,198
   * - ``NUM_TAGS=128 NUM_SLOTS=128``
     - 133,510
     - 26,931
     - 8
     - 32
     - 20,826

At ``NUM_TAGS=128 NUM_SLOTS=128`` synthesis meets the clock with 28 ps to
spare by its layout estimate, and the unit meets its budgets when timed
alone. At ``NUM_SLOTS=128`` the cell count rises, because the free-slot
queue moves into flops, and only the area falls. Synthesis meets the clock
there by 10 ps by its estimate, but ``report_checks`` and the unit timed
alone show a path of -1,322 ps from ``rdata.beat`` to the write mask of the
slot RAM macro (``u_slot``), where the full-size unit meets its budgets. We
have not looked into that path, so this size should not be laid out before
it is understood.

Neither size has been laid out. The equivalence check of the smaller one
(``make equiv_reduced_requester_atl_rob`` with ``EQUIV_THREADS=2`` and
``EQUIV_BUDGET_S=2400``) ended like the full-size check of the reorder
buffer (see Equivalence and netlist simulation), without an answer (exit 2)
after 1,945 s and 4.2 GB, having found no relation between the registers of
the two sides and no difference.

Layout
------

The builds are laid out unit by unit, from the unit modules of this netlist,
with one layout configuration and one constraint file for every unit. The
layout page gives the flow, the settings and the figures of every unit.
