Synthesis and timing
====================

Both builds are synthesized at full size (512 tags, 512-bit data, 1,024
destinations) for ASAP7 at the slow corner, with one 333 MHz clock on ``clk``.
``make synth`` runs it and leaves the netlists and reports in
``build/synth/requester`` and ``build/synth/bridge``. The tool flow behind the
target is described in ``tools/README.rst``.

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

All figures come from ``make synth`` at the slow corner. gatesyn gives two
slacks. The first times the netlist against its own estimate of the layout
(wires, clock tree and port buffers), which is the figure that synthesis
builds towards. The second, from ``report_checks``, takes ideal clocks and
wires by fan-out before any repair, so it is the more pessimistic of the two.
Neither replaces a timed layout.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um²)
     - Slack by layout estimate (ps)
     - Worst slack by report_checks (ps)
     - Total negative slack (ps)
   * - requester
     - 414,277
     - 65,108
     - 79,148
     - +28
     - -302
     - -10,221
   * - bridge
     - 530,503
     - 91,121
     - 100,413
     - -502
     - -514
     - -521,269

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
requester reads, so synthesis removes all but one tile of each bank. There
are 226 clock gates in the requester build.

The bridge build holds the same macros with both VC 0 receive banks in full
(32 tiles of ``fakeregfile_32x46``), and adds the completer's context RAM
(``u_completer.u_ctx``, two ``fakeregfile_128x64``) and its read data RAM
(``u_completer.u_data``, eight ``fakeregfile_64x64``). In all it has 74
``fakeregfile_128x64``, 81 ``fakeregfile_32x46``, 8 ``fakeregfile_64x64``, 4
``fakeram_512x8`` and 226 clock gates.

Failing paths
-------------

Every failing path starts at an input port, and each is a structure in the
RTL, so it must be fixed there. The clock was not relaxed.

.. list-table::
   :header-rows: 1

   * - Build
     - Start
     - End
     - Slack (ps)
     - RTL
     - Suggested change
   * - both
     - ``s_axi_awaddr``
     - ``u_ingress.u_wbuf.stage_offset``
     - -302
     - ``rtl/ingress/atl_ingress_wbuf.sv``, the 65-bit subtraction of
       ``aperture_base`` as the AW is staged (about 33 cells deep, mostly a
       carry chain)
     - Stage the raw address and subtract on the read side, where the path
       starts at a flop, or register AW at the port first
   * - both
     - ``s_axi_araddr``
     - ``u_ingress.u_pipe.u_ar_queue.mem``
     - -317 (bridge with the R channel cut)
     - ``rtl/ingress/atl_ingress_pipe.sv``, the same subtraction on the AR
       side before the AR queue
     - As for AW
   * - requester
     - ``u_rob.g_list[1].u_list.cnt_bank``
     - ``u_rob.g_list[1].u_list.rr_q``
     - -149 (first run)
     - ``rtl/rob/atl_rob_list.sv``, priority count to a 256-wide OR, a
       256-entry round-robin search and ``pick_id + 1``
     - Keep a registered non-zero flag per ID beside the count, and search in
       two levels of 16 with the group ORs in flops
   * - bridge
     - ``m_axi_rid``
     - ``m_axi_rready``
     - -514
     - ``rtl/completer/atl_completer.sv``, ``rready`` from the per-ID head
       lookup of ``rid`` (256 to 1), then ``timed_out`` and ``has_chunk`` of
       that slot (256 to 1) and the free-chunk search
     - Put a register slice on the R channel so that ``rready`` comes from a
       flop, and look up the slot from the registered beat
   * - bridge
     - ``m_axi_rid``
     - ``u_completer.u_rd_done.mem``
     - -314
     - the same lookup feeding the read-done FIFO
     - Fixed by the same register slice

The ten worst endpoints of each run are filled by the AW and R-channel paths,
so the AR and ROB figures come from the first requester run and from the
diagnostic bridge run below. The synthesis script now also writes the worst
500 endpoints (``endpoints.rpt``) so that every path group shows in one run.

The bridge path from ``m_axi_rid`` misses the clock by more than 15%. gatesyn
then builds for the period it can reach (FLOW-042), which hides how far the
other paths are from the clock. To see past it we ran the bridge once more
with the R channel cut from timing. That run met the clock by the layout
estimate (+6 ps), and its worst paths were the two ingress subtractions
above (-317 ps by ``report_checks``). The cut was for diagnosis only and is
not in ``syn/atl.sdc``.

What was run and what was not
-----------------------------

Synthesis and timing of both builds at the slow corner were run with
``make synth``. Layout (``make pnr``), the fast corner, hold timing and the
equivalence check of the netlists against the RTL were not run. The netlists
were not simulated.
