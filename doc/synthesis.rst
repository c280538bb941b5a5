Synthesis and timing
====================

Both builds are synthesized at full size (512 tags, 512-bit data, 1,024
destinations) for ASAP7 at the slow corner, with one 333 MHz clock on
``clk``. ``make synth`` runs both and leaves the netlists and reports in
``build/synth/requester`` and ``build/synth/bridge``. The tool behind the
target and the reports it writes are described in the tool flow notes (Tool
flow, Synthesis).

Unit hierarchy
--------------

A build is far too large to be laid out whole, so the netlist keeps the
units as modules, and each unit is laid out and proved equal to its RTL
alone. The units are ``atl_ingress``, ``atl_ort``, ``atl_timeout``,
``atl_health``, ``atl_rsp_match``, ``atl_rob``, ``atl_link`` and
``atl_regs``, with ``atl_completer`` added in the bridge build
(``UNITS_<build>`` in the Makefile). Everything below a unit is flattened
into it. ``atl_core`` and the interfaces are flattened into the top module,
which then holds only the reset register (``atl_reset``) with its copies and
a few tie cells.

A unit module keeps the ports of its RTL, with one port for each member of
an interface's modport (``axi.awaddr``, ``tbl.req_valid``). No logic or
constant crosses a unit border. Each unit is still built where it stands,
with the timing of its whole build, so the two builds give different
netlists of the same unit. ``make synth`` ends by comparing the unit modules
of the two builds, and none is the same in both.

``syn/netlist_units.py`` then fails if a module other than the top and the
units holds a cell, if a unit is missing, placed twice or holds another
module, or if a cell belongs to no library. It writes each unit alone to
``build/synth/<build>/units/<unit>.v``, which is what the unit's layout
reads, and the drivers and readers of each net between units to
``unit_nets.tsv``. Each unit netlist is then timed alone, and ``units.txt``
lists its cells, registers, macros, clock gates and area.

Constraints
-----------

``syn/atl.sdc`` constrains a whole build. It declares a 3,000 ps clock on
``clk`` and gives every other input and every output a max delay of 1,200 ps
(40% of the period) and a min delay of 0. The AXI fabric, the APB bus and
the link layer run on the same clock, so their logic takes up to 40% of
the cycle and ours gets the rest. ``rst_n`` is an ordinary synchronous input
and is timed like the others. There are no timing exceptions.

``make synth`` fails if any path runs from an input port to an output port.
Such a path would have only 600 ps under these budgets, and the design
drives each output from a flop or a RAM read port.

Port budgets of the units
-------------------------

A unit timed alone needs delays on its ports, and
``syn/unit_budgets.sdc`` sets them from the unit's module name. Every port
gets a min delay of 0, and the max delays follow these rules.

.. csv-table::
   :header: Port of the unit, Max delay outside the unit
   :delim: |

   Wired to a port of the block (``axi.*`` of the ingress and the reorder buffer, ``tl_*``, ``lk_*``, ``lp_req`` and ``lp_ack`` of the link, ``apb_*`` and ``irq`` of the registers, ``m_axi.*`` of the completer, ``src_node``) | 40% of the period, as for the block
   ``rst_n``, the unit's own copy flop of the reset register | 20%, because only the wire to the unit lies outside it
   ``port_en``, the block's ``rst_n`` gated at the top with two flops of the reset register | 1,700 ps, which covers the block's 1,200 ps, about 125 ps for the gate at the slow corner and 350 ps for a buffered wire from the middle of one edge of the block to its far corners (about 800 um on M6), rounded up
   Between two units | 50%
   Between two units, listed as an uneven split | the driver's share given in its row, for both sides

The driver's output delay and the receiver's input delay of a crossing
therefore add up to one period. Units that meet their budgets alone meet the
clock together, once the wires between them fit into the margin that each
side keeps.

``make synth`` checks the block-port patterns against the netlist. A unit
port that a pattern names must reach a port of the block, and a unit port
that reaches one must be named. The completer's ``m_axi.buser`` and
``m_axi.ruser`` are exempt, because the bridge top ties them to 0. No unit
output drives both a port of the block and another unit.

The uneven splits come from timing each unit netlist alone, with nets of
more than 64 readers taken as ideal because their buffer trees are left to
the layout. For each port we take the unit's share of a path, from the
clock edge to an output or from an input to the capturing register. A
crossing that no path through a unit touches is split 50/50 where both sides
fit, and otherwise in steps of 5% so that both keep the same margin (``cfg``
gets 10% at the registers and 90% in the ingress aperture subtract). A path
straight through a unit would get no time at all under 50/50, so a crossing
on such a path is split at the middle of its window, to 0.5%, with 200 ps
added for each unit passed. The layout needs that room, because hold repair
pads a path through a unit to at least the spread of the clock tree.

``make synth`` writes each crossing with both shares to
``build/synth/<build>/crossings.txt``, and the worst and total negative
slack of each unit under its budgets to ``budgets.txt``. These figures take
ideal clocks and no wires between units, so only the layout of a unit signs
its budgets off. The layout constraints hold a copy of the splits,
rounded and widened where hold padding needs room (Layout, Constraints), and
``make pnr_table`` checks that the two sides of each crossing between the
laid-out units still add up to the period.

Memories and clock gates
------------------------

The RAM wrappers keep arrays of up to 4,096 bits in flops. Larger arrays are
tiled from the platform's macros when ``ATL_SYNTH_MACROS`` is defined, which
only synthesis does, and each wrapper picks the macro shape with the least
total area. ``atl_ram_1r1w`` uses the 1R1W register files with bit mask
(``fakeregfile_128x64``, ``fakeregfile_64x64``, ``fakeregfile_32x46``), and
``atl_ram_1p`` the single-port RAMs without mask (``fakeram_512x8``,
``fakeram7_256x32``, ``fakeram_256x64``, ``fakeram7_2048x39``).

The macros leave their outputs undefined after a cycle without a read (and
the single-port ones after a write), so each wrapper adds a hold register of
the word width, 512 flops on a 512-bit data RAM. A read and a write of the
same word in one cycle return the old word, as in the simulation model.

.. csv-table:: Macros of the builds (``make synth``)
   :header: Instance, Macro, Requester, Bridge
   :delim: |

   ``u_rob.u_rd.u_data`` (read data, 512 x 512) | ``fakeregfile_128x64`` | 32 | 32
   ``u_rob.g_list[0..1].u_list.u_next`` | ``fakeregfile_128x64`` | 10 | 10
   ``u_rob.u_rd.u_free``, ``u_rob.u_rd.u_slot`` | ``fakeregfile_128x64`` | 8 | 8
   ``u_ingress.u_tx.u_queue`` | ``fakeregfile_128x64`` | 10 | 10
   ``u_ort.u_ctx``, ``u_ort.u_free`` | ``fakeregfile_128x64`` | 12 | 12
   ``u_completer.u_ctx`` | ``fakeregfile_128x64`` | none | 2
   ``u_completer.u_data`` | ``fakeregfile_64x64`` | none | 8
   ``u_link.u_rx`` VC 1 queue (two banks of 552 bits) | ``fakeregfile_32x46`` | 24 | 24
   ``u_link.u_rx`` VC 0 queue (two banks of 683 bits, flops in the requester build) | ``fakeregfile_32x46`` | none | 30
   ``u_ingress.u_wbuf.u_data`` | ``fakeregfile_32x46`` | 13 | 13
   ``u_timeout.u_timer_ram`` | ``fakeregfile_32x46`` | 8 | 8
   ``u_ingress.u_pipe.u_map`` (1,024 x 11) | ``fakeram_512x8`` | 4 | 4
   Total | | 121 | 161

``atl_clock_gate`` becomes the library's integrated gate
``ICGx2_ASAP7_75t_R``, with ``test_en`` on its scan enable.

Results
-------

Synthesis gives two slacks. The first times the netlist against an estimate
of the layout (wires, clock tree and port buffers), and is what synthesis
builds towards. The second takes ideal clocks and wires by fan-out before
any repair, so an undersized driver on a large net can make it the more
pessimistic of the two. Neither replaces a timed layout.

.. csv-table:: Whole builds at the slow corner (``make synth``)
   :header: Build, Cells, Registers, Area (um²), Clock gates, Slack by layout estimate (ps), Worst slack by ideal clocks (ps), Total negative slack (ps)
   :delim: |

   requester | 425,607 | 68,029 | 80,451 | 242 | +26 | +122.7 | 0
   bridge | 541,520 | 95,258 | 101,798 | 294 | +2 | +66.6 | 0

By the layout estimate, the latest path of the requester build runs from the
response matcher's tag register (``u_rsp_match/s1_tag_q``) to a bank
clock-gate enable of the table state (``u_ort/u_state``). That of the bridge
build runs from the completer's R output slice (``u_completer/u_r_slice``) to
a group clock-gate enable of its slot table (``u_completer/u_slots``). By
ideal clocks the worst paths are these.

.. csv-table:: Worst paths by ideal clocks (``make synth``)
   :header: Build, Start, End, Slack (ps)
   :delim: |

   requester | ``u_rob/link_tag_q`` | ``u_rob/g_list[1].u_list.prio_any_q`` | +122.7
   bridge | ``u_completer/u_b_slice.rd_ptr`` | ``u_completer/u_wr_done.wr_ptr`` | +66.6

Neither build has a path from the ingress through the health manager or the
reorder buffer and back, because the ingress takes the health state and its
slot and token counts from flops.

The units hold the cells below. The top module of each build holds the reset
register and its copies (9 flops in the requester build and 10 in the bridge
build) and 12 other cells. ``units.txt`` and ``budgets.txt`` also give the
area of each unit and its slack under the port budgets. Timed alone under
the budgets of ``syn/unit_budgets.sdc``, one unit misses the clock before
layout repair, the bridge build's completer by 5.2 ps. Every other unit
meets it. The unit layouts decide, with their own repair.

.. csv-table:: Units of the builds (``make synth``)
   :header: Unit, "Cells, requester", "Registers, requester", "Macros, requester", "Cells, bridge", "Registers, bridge", "Macros, bridge"
   :delim: |

   ``atl_ingress`` | 21,932 | 4,504 | 27 | 21,808 | 4,504 | 27
   ``atl_ort`` | 47,078 | 5,073 | 12 | 46,843 | 5,073 | 12
   ``atl_timeout`` | 77,026 | 11,820 | 8 | 77,035 | 11,820 | 8
   ``atl_health`` | 82,203 | 8,404 | 0 | 83,705 | 8,404 | 0
   ``atl_rsp_match`` | 3,476 | 1,120 | 0 | 3,469 | 1,120 | 0
   ``atl_rob`` | 172,087 | 31,806 | 50 | 171,873 | 31,806 | 50
   ``atl_link`` | 12,110 | 3,294 | 24 | 22,059 | 6,071 | 54
   ``atl_regs`` | 9,674 | 1,999 | 0 | 9,540 | 1,999 | 0
   ``atl_completer`` | none | none | none | 105,166 | 24,451 | 10

Units at reduced size
---------------------

A unit that cannot be laid out at full size is also laid out at a reduced
size. We synthesize it alone, as the top, with some of its parameters
overridden, so the package and the RTL stay as they are.
``REDUCED_PARAMS_<unit>`` in the Makefile holds the overrides, which come on
top of the parameters that the build gives the unit. The run reads the
layout constraints with the unit as the design, so the ports get the budgets
that the unit's full-size layout uses.

.. csv-table:: Reduced sizes set in the Makefile (macros by ``make synth_reduced_<build>_<unit>``)
   :header: Unit, ``REDUCED_PARAMS_<unit>``, Macros
   :delim: |

   ``atl_rob`` | ``NUM_TAGS=128 NUM_SLOTS=128`` | 8 instead of 50, because the read data RAM needs 8 tiles and the slot, next-token and free-slot RAMs fall below 4,096 bits into flops
   ``atl_ingress`` | ``WBUF_BEATS=16`` | 27 as at full size, because the write buffer still takes the same 32-word macros

Note that ``NUM_TAGS`` is also a parameter of the interfaces, and an
interface port of the top keeps the widths of the interface's defaults. At
``NUM_TAGS=128`` the reorder buffer's tag and token ports therefore stay as
wide as at full size, and the buffer reads only their low bits.

``make synth_reduced_<build>_<unit>`` synthesizes the unit alone at the
reduced size into ``build/synth/<build>/reduced/<unit>``, times and counts
it, and writes its reference for the equivalence check with the same
parameters. ``make layout_reduced_<build>_<unit>`` lays that netlist out, and
``make equiv_reduced_<build>_<unit>`` proves it, or the netlist named by
``REDUCED_NETLIST``, equal to the reference. For example, the routed reorder
buffer of the bridge build at reduced size is checked with ``make
equiv_reduced_bridge_atl_rob
REDUCED_NETLIST=build/pnr/bridge/atl_rob_reduced/atl_rob.v``. Every unit
passes its layout at full size, so these targets were not run on this RTL
(Layout, Results).

Equivalence and netlist simulation
----------------------------------

``make equiv_<build>`` proves each unit module of a netlist equal to the RTL
of that unit, and the top module equal to the RTL of the top with the units
as boxes. It runs ``make equiv_run_<build>_<unit>`` for each part, skipping
a bridge unit whose netlist and reference match a unit that passed in the
requester build. ``NETLIST_<build>`` names the netlist and defaults to the
output of ``make synth``. With ``%`` in place of the unit name it names one
netlist per unit, which is how the routed units are checked, and the top
module then comes from ``make synth``.

The reference of a unit is the unit alone as its own top, written by ``make
synth`` from the RTL it synthesized, with the macros as boxes compared at
their pins and with the parameters that the build gives the unit
(``PARAMS_<build>_<unit>``). Both sides are held in reset for four cycles of
``clk`` and then compared cycle by cycle with every input free, so the proof
holds in any surroundings but only for states reachable after reset.
Registers need not pair one to one. Synthesis keeps the power-up value of
registers without a reset, so that a register that can only ever load 0
stays in the netlist and pairs with its RTL twin. The tap, filler and decap
cells of a routed netlist are dropped. Each unit runs as a separate job with a
budget of 3,600 s (``EQUIV_BUDGET_S``), and a difference, an undecided point
or a run over the budget fails it.

``make gls_<build>`` simulates the whole netlist with the ASAP7 RVT cell
models, without timing, and with our own macro models in ``dv/gls``. These
return X after a cycle without a read (and after a write for the
single-port RAMs), so a wrapper that used such data would pass in RTL
simulation and fail here. The first of the two tests in
``dv/gls/test_gls.py`` starts with all flops and macro words at X, drives
the inputs to 0 except ``s_axi_rready`` and ``s_axi_bready`` (held at 1) and
``rst_n`` (low for 10 cycles), and idles for 1,000 cycles. The control
outputs below must be 0 or 1 from the end of reset on, and ``tl_ready`` must
rise.

.. csv-table::
   :header: Interface, Control outputs checked
   :delim: |

   AXI slave | ``s_axi_arready``, ``s_axi_awready``, ``s_axi_wready``, ``s_axi_rvalid``, ``s_axi_bvalid``
   AXI master (bridge build) | ``m_axi_arvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_rready``, ``m_axi_bready``
   Link | ``tl_tx_d_valid``, ``tl_tx_h_valid``, ``tl_rx_credit_vc0``, ``tl_rx_credit_vc1``, ``tl_ready``
   Power and registers | ``lp_req``, ``apb_pready``, ``apb_pslverr``, ``irq``

The second test reuses the top-level environment of ``dv/tb`` at the ports.
After the bring-up over APB, the requester build takes 200 random reads
and writes of 1 to 4 beats on 24 IDs and 16 destinations, with R and B
backpressure. The bridge build takes 120 such requests and 120 inbound reads
and writes from four far sources into local memory. Responses, data,
counters and the tag count are checked against the reference model in
``dv/model``.

.. csv-table:: Checks of the synthesized netlists
   :header: Check, Make target, Requester, Bridge
   :delim: |

   Netlist from X through reset, and the traffic test | ``make gls_<build>`` | pass | pass

The units were proved on their routed netlists, and the layout notes
give those results (Layout, Routed netlist checks).
