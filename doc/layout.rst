Layout
======

Both builds are laid out unit by unit. Each unit of a build is placed and
routed alone from its own module of the hierarchical netlist that ``make
synth`` writes (``build/synth/<build>/units/<unit>.v``), with one flow
configuration (``syn/pnr/config.mk``) and one constraint file
(``syn/pnr/atl_layout.sdc``) for every unit. The requirements allow this for a
block past 40,000 cells, and both builds are far past it (about 429,000 cells
and 121 macros in the requester build, 542,000 cells and 161 macros in the
bridge build). Laid out whole, the requester build missed four times on
routing congestion at the bands of macros along the core edges, where the
wide port buses cross them. The largest unit, the reorder buffer, has 40 %
of the requester's cells and 50 of its macros, and its own buses only.

The units are those of the RTL. The reset register and a few tie cells stay
at the top of each build and are not laid out.

.. list-table::
   :header-rows: 1

   * - Unit (module)
     - Builds
     - Cells, requester
     - Cells, bridge
     - Macros, requester / bridge
   * - ``atl_ingress``
     - both
     - 21,265
     - 20,814
     - 27 / 27
   * - ``atl_ort``
     - both
     - 47,290
     - 46,977
     - 12 / 12
   * - ``atl_timeout``
     - both
     - 78,142
     - 77,084
     - 8 / 8
   * - ``atl_health``
     - both
     - 78,560
     - 78,339
     - 0 / 0
   * - ``atl_rsp_match``
     - both
     - 3,467
     - 3,475
     - 0 / 0
   * - ``atl_rob``
     - both
     - 169,576
     - 169,304
     - 50 / 50
   * - ``atl_link``
     - both
     - 11,491
     - 21,096
     - 24 / 54
   * - ``atl_regs``
     - both
     - 9,538
     - 9,573
     - 0 / 0
   * - ``atl_completer``
     - bridge
     - none
     - 105,231
     - 10

The cell counts are those of synthesis. Every unit is synthesized in place,
with the timing of its own build, so no unit netlist is the same in both
builds, and each of the 17 units gets a layout of its own.
``PNR_SHARED_UNITS`` in the Makefile would name a unit whose two netlists
are the same, and the bridge build would then take the requester's layout
after a byte compare of the two netlists. It is empty.

Running it
----------

``make pnr`` synthesizes both builds and then runs one layout per unit, three
at a time (``PNR_JOBS``) with four threads each (``PNR_CORES``), the largest
units first. ``make layout_<build>_<unit>`` runs one layout on the netlist
that synthesis left, and ``make layout_<build>`` runs every unit of one
build. Each layout starts from an empty folder ``build/pnr/<build>/<unit>``,
which holds the flow's results, reports and logs, the routed netlist
``<unit>.v`` and the figures in ``summary.txt``. At the end ``make pnr``
prints one table of every unit (``make pnr_table`` prints it again) and fails
unless every unit passes. The tools behind these targets are listed in
``tools/README.rst``.

A unit passes when every net is routed, the router leaves no DRC violation,
neither corner has negative setup or hold slack after extraction of the
routed layout, and every port but the clock has a min and a max delay of its
own direction. ``syn/pnr/signoff.tcl`` writes the worst setup and hold end at
each corner, the count of signal nets without a wire, and the ports and their
delays as the timer holds them. ``syn/pnr/pnr_report.py`` reads these and the
router's DRC count, and fails on a missing report, a missing corner or a
value it cannot read.

Constraints
-----------

The clock is the 3,000 ps clock of synthesis on ``clk``. Every other port
has a max and a min delay on a virtual copy of it, ``clk_ports``, whose
latency follows the arrival of the unit's own clock tree from the floorplan
on, as if the flops on the far side of the port sat on a tree like ours. The
min delay is 0 on every port, because a neighbour's flop may sit right at
the pin. The max delays depend on what the port connects to.

.. list-table::
   :header-rows: 1

   * - Port of a unit
     - Max input or output delay
   * - Wired straight to a port of the block
     - 1,200 ps (40 %), as in synthesis
   * - Between two units, or from the reset register or a tie at the top
     - 1,500 ps (50 %), unless the crossing has an uneven split
   * - Between two units, uneven split
     - the driver's share of the period as the receiver's input delay, the
       rest as the driver's output delay

So on every crossing the driver's output delay and the receiver's input
delay add up to one period, and units that meet their constraints alone
meet the clock together, once the wires between them fit into the margin
that each side keeps. The layout table checks this sum on every net between
two units, from the net list that synthesis writes with the unit netlists
(``build/synth/<build>/unit_nets.tsv``) and the port delays as each layout's
timer holds them. The block ports are named by pattern for each unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Ports of the block
   * - ``atl_ingress``
     - ``axi.*`` (the AW, W and AR channels of the AXI slave), ``src_node``
   * - ``atl_rob``
     - ``axi.*`` (the R and B channels)
   * - ``atl_link``
     - ``tl_*``, ``lk_*``, ``lp_req``, ``lp_ack``
   * - ``atl_regs``
     - ``apb_*``, ``irq``
   * - ``atl_completer``
     - ``m_axi.*``, ``src_node``

Synthesis checks these patterns against the connections of the netlist. No
unit output drives both a port of the block and another unit.

Many unit ports are on combinational paths that pass through a unit, from
one of its inputs to one of its outputs. Under an even split such a path
would get no time inside the unit at all, so the interfaces on it are split
unevenly. The constraint file lists each of these crossings with the driver,
the receiver, both port names, the driver's share in percent and the reason
for it, so both sides of a crossing come from one row. A driver port with
several receivers takes the largest output delay of its rows. The shares
come from the timing of the crossings in the synthesized netlists of both
builds, and leave every unit on such a path the same margin. These are the
longest paths through a unit at the slow corner, without wires.

.. list-table::
   :header-rows: 1

   * - Unit
     - From, to
     - Delay (ps)
   * - ``atl_ort``
     - ``tx.req_tag`` and ``rsp.evt_tag`` to ``cpl_write.code``, the events,
       ``abort_*.accepted``, ``strike.strike_valid`` and ``cpl_read.*``
     - 1,600 to 2,100
   * - ``atl_ort``
     - ``rsp.evt_tag`` to ``rsp.verdict``
     - 1,070 to 1,150
   * - ``atl_ort``
     - ``tx.req_tag`` to ``tx.grant`` and ``tx.discard``
     - 900 to 1,280
   * - ``atl_health``
     - ``lookupN.dest`` to ``lookupN.state``, ``hcmd.rd_dest`` to
       ``hcmd.rd_*``
     - 700 to 1,050
   * - ``atl_timeout``
     - ``tagstate.live`` to ``abort_rd.valid`` and ``abort_wr.valid``
     - 470 to 500
   * - ``atl_ingress``
     - ``rob.rsv_avail`` to ``rob.append_*`` and ``alloc.valid``
     - 320 to 440
   * - ``atl_link``
     - ``cpl_data.beats_m1`` to ``req_data.ready`` and ``cpl_data.ready``
     - 140 to 250
   * - ``atl_rsp_match``
     - ``rsp.ctx_steal`` to ``rsp.ctx_rd_en``, ``rsp.ctx_rd_data`` to the
       event fields
     - 120 to 240
   * - ``atl_completer``
     - ``rst_n`` to ``inb.ready``
     - 240

The longest chains of units in one cycle (ingress to table, table to ingress
and back, completer to registers, link to completer, registers to completer
and ingress) leave 390 to 460 ps of the period for the wires between units.

``rst_n`` and ``port_en`` come from the reset register at the top, straight
from its flops, so their input delay is 600 ps (20 %) in every unit. Some
units pass them on to a ready in the same cycle.

The virtual clock has one latency for both corners, from the soonest
arrival of the unit's tree at the fast corner to the latest at the slow one,
so the port checks are the harder ones at both corners. A path from an input
into a register therefore needs up to that spread as min delay, which hold
repair adds, and so does a path from a register to an output. In the bridge
build the spread is about 150 to 370 ps in the link interface and 190 to
370 ps in the completer, while the tree of either unit spans only 100 ps
and 40 ps at one corner.

We would rather have the virtual clock follow the tree at each corner on its
own, but the timer can only do that with a timing mode for each corner, and
the stock flow times both corners in one mode. A latency given separately
for min and max on ``clk_ports`` does not help either, because the timer
applies a source latency by early and late arrival alone: setup at an output
still took the soonest arrival and hold the latest. So the spread stays, and
a crossing that leaves a unit's outputs little of the period must leave room
for the padding too. A flop feeding such an output needs about the spread
less its clock-to-output delay as padding at the fast corner, and the hold
buffers that make it up are about 2.5 times slower at the slow corner, where
they count against setup. These crossings have the reason ``padding`` in the
constraint file, and their shares come from the layouts that failed on them.

.. list-table::
   :header-rows: 1

   * - Crossing
     - Driver's share
     - Figures it was set from (layouts with 15 % and 30 %)
   * - ``inb.hdr``, link interface to completer
     - 25 % (was 15 %)
     - Link interface: hold -83.6 ps at the fast corner with setup +11 ps
       at the slow one, so 84 ps of padding at the fast corner (about 210 ps
       at the slow one) did not fit. Completer: the worst path from
       ``inb.hdr`` into a register had +366 ps, and 300 ps of it went to the
       link interface.
   * - ``cpl_data.sop``, ``cpl_data.valid``, ``cpl_data.beats_m1``,
       completer to link interface
     - 22 % (was 15 %)
     - Completer: hold -42.4 ps at the fast corner with setup +20 ps at the
       slow one. Link interface: the path from ``cpl_data.beats_m1`` through
       to ``req_data.ready`` had +24 ps, so the 210 ps that the completer
       gained had to come from ``req_data.ready``.
   * - ``req_data.ready``, link interface to ingress
     - 37 % (was 30 %)
     - Keeps the link interface's paths from ``cpl_data`` to
       ``req_data.ready`` at their margin. The ingress had +300 ps on its path
       from ``tx_data.ready`` to ``tx.req_send`` after the clock tree, of
       which it gives 210 ps.

The constraint file has one timing exception. A path straight through a
unit, from an input to an output, is checked against the period less its
input and output delays alone, without the latency of ``clk_ports``
(``set_max_delay`` of one period and ``set_min_delay`` of 0, both with
``-ignore_clock_latency``). Such a path starts and ends at flops of other
units, whose own port checks already cover their trees. Timed against the
virtual clock, it would lose the whole latency spread from its setup time
and need as much again as min delay, for which the splits of the period leave
no room.

The file also caps the fanout of every net at 32, so that layout builds a
tree for the few wide enables that synthesis left on one driver.

Floorplan and settings
----------------------

Every unit runs the stock flow for ASAP7 with the settings below. A setting
``X`` can be given for one unit as ``X_<unit>`` in ``syn/pnr/config.mk``,
which is how the few units that differ are set.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``CORNERS``
     - ``WC BC``
     - Setup and hold are signed off at the slow (0.63 V, 100 C) and the fast
       (0.77 V, 25 C) corner. ``WC_LIB_FILES`` and ``BC_LIB_FILES`` add the
       macro libraries to the cell libraries of each corner. Each macro has
       one Liberty file, so it has the same timing at both.
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - ``fakeregfile_128x64``, ``fakeregfile_64x64``, ``fakeregfile_32x46``,
       ``fakeram_512x8``
     - The macros that the RAM wrappers pick in either build.
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - The platform has abstracts of these macros but no GDS.
   * - ``CORE_UTILIZATION``
     - 40 %, 35 % for ``atl_rob``, 30 % for ``atl_ort``, ``atl_ingress`` and
       ``atl_link``
     - Leaves the rows room for hold buffers. At 40 % the table found its rows
       too full for some 600 hold fixes.
   * - ``CORE_MARGIN``
     - 2 um
     - The ports are placed on the die edge, and the units are small enough
       that their buses need no ring of their own.
   * - ``IO_PLACER_H``, ``IO_PLACER_V``
     - M4 and M5, and for ``atl_link`` M4 and M6, M5 and M7
     - The link interface has 6,574 ports. On M4 and M5 alone, at every
       second track, they need a die of about 160 um a side, whose clock tree
       spread so far that hold repair at the ports of the bridge build took
       over 26,000 buffers. With two layers each way its die is sized by its
       cells.
   * - ``MACRO_PLACE_HALO``, ``MACRO_ROWS_HALO_X``
     - 10 um by 4 um, rows 10 um clear of a macro's sides
     - Each macro has its pins on M4 in one column along a side (209 pins on
       the 33.6 um side of a ``fakeregfile_128x64``). The channel in front of
       them holds no cells and no rows, so no rails and no vias from the rails
       up to the M5 straps, and is left to the wires out of the pins.
   * - ``POST_MACRO_PLACE_TCL``
     - ``syn/pnr/macro_grid.tcl``
     - Moves each macro by at most half a track so that its pin column has
       an M5 track 1 nm inside its edge. With the column at other offsets the
       router left two violations at every supply stub of the macro next to
       a connected pin (1,919 in the table, which fell to 33 once snapped).
       The one unit that had routed clean before, the completer, had its
       macros at this offset by chance.
   * - ``PRE_GLOBAL_ROUTE_TCL``, ``MACRO_PIN_FENCE``
     - ``syn/pnr/macro_pins.tcl``, ``all``
     - Puts an M5 blockage as wide as a supply strap (0.12 um) over the pin
       column of every macro, unless a strap of the grid already lies there.
       With ``mirrored`` only the columns of macros mirrored in x get one,
       which is what the attempts and constraint runs below used. See the
       note on pin access below. Of the units that passed before the fence
       was added, only the requester build's link interface was laid out
       again.
   * - ``PLACE_DENSITY``, ``CELL_PAD_IN_SITES_GLOBAL_PLACEMENT``
     - 0.60, 0.50 for ``atl_rob``, ``atl_ort`` and ``atl_ingress``, 1 site
     - The stock density for ASAP7, lower where the macros crowd the
       routing, with one site of padding to spread the small cells of wide
       selects.
   * - ``GLOBAL_PLACEMENT_ARGS``
     - ``-routability_target_rc_metric 0.7``
       ``-routability_max_inflation_ratio 5``
     - Global placement swells the cells of crowded areas until the busiest
       1 % of the routing grid is at 70 % of its capacity.
   * - ``HOLD_SLACK_MARGIN``
     - 0, 20 ps for ``atl_ort`` and ``atl_link``
     - The table missed hold at the fast corner by 1.8 ps on its first
       attempt, and passed with repair aiming 20 ps past. The bridge build's
       link interface lost 4.8 ps after routing on ``inb.data`` and passed
       with the same margin.
   * - ``POST_CTS_TCL``
     - ``syn/pnr/hold.tcl``
     - Repairs hold after the clock tree with up to 60 % more cells as
       buffers, where the flow stops at 20 %. Every port has a min delay of
       0 against a virtual clock whose latency spans the soonest arrival at
       the fast corner and the latest at the slow one, so every input path
       into a register needs up to that spread as delay. In the link
       interface that took over 9,000 buffers.
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/pnr/signoff.tcl``
     - Writes the sign-off reports that ``pnr_report.py`` reads.
   * - ``NUM_CORES``
     - 4
     - Three layouts run side by side on a shared machine.

Pin access at the macros
~~~~~~~~~~~~~~~~~~~~~~~~

The router's violations in the ingress all sat at macro pin columns, most
of them at two of its seven macros mirrored in x (``MY``, pins on the right
side). Of the 218 left by its first attempt (requester build), 200 were on
M4 and M5 within 0.1 um of the columns of ``u_tx`` row 2 column 0 and row 0
column 1:
end-of-line spacing and keep-out to the macro's own M4 obstruction, and
shorts and spacing to its VDD and VSS stubs. The other 18 were cut and
end-of-line spacing between vias at the columns of two macros in ``R0``. The
channels in front of the failing columns were no more crowded than the
others.

The routed nets show the cause. Where an M5 track crosses a pin column
(the grid snap puts one 1 nm inside the column), the router drops its via
onto the pin and adds an M4 patch from 61 to 11 nm to the left of it, to
meet the minimum area. On a macro in ``R0`` that patch lies outside the
macro. On a mirrored macro it reaches 84 nm into the macro, across the 76 nm
gap to the obstruction and over the ends of the stubs. The other mirrored
macros routed clean because a supply strap of the M5 grid lay over their
pin columns, so their wires left the pins on M4 and went up outside. The
fence gives every mirrored column that condition. With the mirrored columns
fenced, the reorder buffer still left 26 violations on M5 and V4 between
the vias of neighbouring pins at columns on the left side, so now every
column is fenced, and every pin is reached on M4 first. The channel width,
the layer range and the layer adjustment of global routing were left alone,
since nothing pointed at capacity.

Tuning runs
-----------

The settings above were found on layouts of the requester build and of the
bridge build's link interface and completer from netlists of the RTL before
its last changes, and the M5 fence on routing trials and on the reorder
buffer, whose RTL is changing. Those runs tuned the floorplans and do not
count as attempts. They showed these effects.

.. list-table::
   :header-rows: 1

   * - Change
     - Effect
   * - Even split on every crossing
     - Every path through a unit failed setup by the length of the path,
       up to 913 ps in the health manager (``hcmd.rd_strikes``).
   * - Uneven splits of the crossings
     - The timeout engine passed at both corners. The health manager failed
       only on ``lookup2.state``, whose split was then corrected.
   * - Paths through a unit timed against the virtual clock
     - The completer's ``pwr.lp_block`` to ``inb.ready`` lost 191 ps of
       setup to the latency spread (395 ps late, 204 ps early) and needed as
       much min delay, and ``rst_n`` to ``rx.ready`` in the response
       matcher failed hold by 22 ps for the same reason.
   * - 4 um macro halos, unsnapped macros
     - Detailed routing did not close: 568 violations in the table, 1,541 in
       the ingress and 3,956 with unrouted nets in the reorder buffer, almost
       all on M4 at the macros' pin columns.
   * - 10 um halos and rows clear of the pin columns
     - 1,919 violations in the table, still at the pin columns.
   * - Macros snapped to the track grid
     - 33 violations in the table, at one macro, and 76 in the ingress.
   * - Link interface with ports on M4 and M5 only
     - A die of 173 um a side at 12 %. Hold repair at its ports took 9,526
       buffers in the requester build and 26,269 in the bridge build.
   * - Link interface with ports on four layers, and a fanout cap of 32
     - A die sized by its cells at 30 %. A write enable of the bridge
       build's receive queue that drove 588 macro pins from one buffer
       (setup -1,516 ps) became a tree and met setup.
   * - M5 fence, routed on the placement of the ingress's first attempt
       (requester build, current RTL)
     - Global and detailed routing of the saved placement, with five of its
       seven mirrored columns fenced (two lay under straps), ended with no
       violation, where the same placement had left 218 (3 min 36 s).
   * - M5 fence over the mirrored columns of the reorder buffer (requester
       build, current RTL)
     - 25 mirrored columns fenced (one lay under a strap). Detailed routing
       fell from 19,933 violations to 12 at its best iteration and ended
       with 26, against about 4,000 before, so the layout was not
       extracted. The 26 are end-of-line and cut spacing between signal
       wires on M5 and V4, none of them at a macro's obstruction or stubs.
       With placement estimates on the globally routed layout, setup was
       -4.2 ps at the slow corner (``local_free_q[27]``) and hold -68.9 ps
       at the fast corner on ``alloc.rsv_avail``, an output fed from flops
       with 20 % of the period on its side (12 min 34 s).
   * - M5 fence over every column, routed on the placement of the
       ingress's first attempt (requester build, current RTL)
     - 24 columns fenced (three lay under straps). Detailed routing started
       from 1,666 violations instead of 2,962 and ended with none, in under
       a minute.
   * - M5 fence over every column of the reorder buffer (requester build,
       current RTL, with the settings above)
     - 47 columns fenced (three lay under straps). Routed clean, every net
       routed. Setup +3.9 ps and +48.1 ps, hold +16.5 ps and -69.1 ps
       (``alloc.rsv_avail[1]``) at the slow and fast corner, 211,730 cells
       on 107,316 um² (7 min 5 s). This is the first layout of the reorder
       buffer that routed.
   * - M5 fence over every column of the reorder buffer (bridge build,
       current RTL, with the settings above)
     - 49 columns fenced (one lay under a strap). Routed clean, every net
       routed. Setup +25.2 ps and +40.4 ps, hold -17.1 ps (a macro's
       ``wdata_in`` in ``u_rd.u_data``) and -112.1 ps
       (``alloc.rsv_avail[2]``) at the slow and fast corner, 213,515 cells
       on 107,351 um² (8 min 19 s).

Results
-------

The figures below come from the last layout of each unit on the netlists that ``make synth`` wrote for the RTL of this release candidate, with the settings and constraints above, read by ``make pnr_table``. Slacks are the worst end at each corner after extraction of the routed layout, in ps. 15 of the 17 unit layouts pass. The crossing check of the table passed in both builds: the output and input delays of all 8,163 crossings of the requester build and 9,886 of the bridge build add up to the period.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Cells
     - Macros
     - Core (um²)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Unrouted
     - Result
   * - ``atl_ingress``
     - requester
     - 39,375
     - 27
     - 25,256
     - +6.1
     - +20.3
     - +47.3
     - -6.6
     - 0
     - 0
     - fails hold at BC (hl_tx.dest)
   * - ``atl_ort``
     - requester
     - 67,832
     - 12
     - 30,375
     - +43.1
     - +45.9
     - +310.6
     - +19.7
     - 0
     - 0
     - pass
   * - ``atl_timeout``
     - requester
     - 95,281
     - 8
     - 27,090
     - +14.2
     - +50.9
     - +311.6
     - +10.2
     - 0
     - 0
     - pass
   * - ``atl_health``
     - requester
     - 95,329
     - 0
     - 24,456
     - +78.5
     - +66.0
     - +290.9
     - +28.3
     - 0
     - 0
     - pass
   * - ``atl_rsp_match``
     - requester
     - 6,625
     - 0
     - 1,280
     - +225.5
     - +28.9
     - +347.5
     - +10.8
     - 0
     - 0
     - pass
   * - ``atl_rob``
     - requester
     - 208,787
     - 50
     - 105,537
     - +28.1
     - +43.2
     - +66.2
     - +20.6
     - 0
     - 0
     - pass
   * - ``atl_link``
     - requester
     - 35,925
     - 24
     - 13,624
     - +82.2
     - +32.9
     - +321.4
     - +19.3
     - 0
     - 0
     - pass
   * - ``atl_regs``
     - requester
     - 12,937
     - 0
     - 3,345
     - +29.4
     - +30.7
     - +200.7
     - +6.9
     - 0
     - 0
     - pass
   * - ``atl_ingress``
     - bridge
     - 36,466
     - 27
     - 25,239
     - +7.3
     - +31.1
     - +48.3
     - +19.4
     - 0
     - 0
     - pass
   * - ``atl_ort``
     - bridge
     - 66,518
     - 12
     - 30,159
     - +37.2
     - +31.8
     - +347.8
     - +13.0
     - 0
     - 0
     - pass
   * - ``atl_timeout``
     - bridge
     - 93,330
     - 8
     - 26,807
     - +13.6
     - +43.5
     - +311.3
     - +15.3
     - 0
     - 0
     - pass
   * - ``atl_health``
     - bridge
     - 93,182
     - 0
     - 24,304
     - +52.8
     - +51.8
     - +224.4
     - +37.2
     - 0
     - 0
     - pass
   * - ``atl_rsp_match``
     - bridge
     - 6,221
     - 0
     - 1,280
     - +240.8
     - +21.8
     - +347.6
     - +18.9
     - 0
     - 0
     - pass
   * - ``atl_rob``
     - bridge
     - 206,728
     - 50
     - 105,256
     - -41.3
     - +33.9
     - +26.1
     - -3.2
     - 0
     - 0
     - fails setup at WC (alloc.rsv_avail) and hold at BC (alloc.local_valid)
   * - ``atl_link``
     - bridge
     - 64,018
     - 54
     - 28,696
     - +2.7
     - +32.0
     - +78.0
     - +19.4
     - 0
     - 0
     - pass
   * - ``atl_regs``
     - bridge
     - 12,799
     - 0
     - 3,348
     - +28.7
     - +31.2
     - +199.9
     - +9.2
     - 0
     - 0
     - pass
   * - ``atl_completer``
     - bridge
     - 142,538
     - 10
     - 43,256
     - +3.0
     - +55.2
     - +78.4
     - +8.9
     - 0
     - 0
     - pass

Layouts of this release candidate
---------------------------------

The RTL of this candidate reads every array in range, builds the link's and the completer's headers from one field set, and writes the register slice's data register once, so every unit netlist changed. All 17 units were laid out again from the netlists of ``make synth`` on it, with ``PNR_CORES=2`` and up to ten layouts side by side. The first round used the settings above with the fence on every pin column, and with wider splits for the hold padding on the outputs that had missed hold in the attempts on the earlier RTL (``tagstate.live`` and ``tagstate.quarantined`` 27 %, ``alloc.rsv_avail`` 27 %, ``tx.req_tag`` 22 %, ``hl_alloc.dest`` 17 %). Each later round changed the splits or settings named in the table, and every unit whose side of a changed crossing moved was laid out again, so that both sides of every crossing come from the same constraints. Some layouts of the second round ended early when the disk filled up, and were run again in the third.

.. list-table::
   :header-rows: 1

   * - Round
     - Change
     - Outcome
   * - 1
     - as above, with ``hl_tx.dest`` at 14 % and ``lookup2.state`` at 44 %
     - Pass: health, timeout, table and response matcher of both builds, registers and link of the requester build. Both reorder buffers routed clean, which the earlier RTL never did, and missed hold on ``ret.tag`` at BC (-24.5 and -57.9) and by 1 to 3 ps at WC. The ingress missed setup through the unit to ``tx.req_abort`` (-48.0 and -52.9 at WC), because ``hl_tx.state`` had lost 4 % of its room, and the bridge ingress also on ``tx_data.beats_m1`` (-32.6). The completer missed setup by 0.6 ps on ``inb.ready``.
   * - 2
     - ``hl_tx.dest`` 15 %, ``lookup2.state`` 42 %, ``tx_data.beats_m1`` 20 %, setup margin of 20 ps for the completer
     - The ingress met setup and missed hold at BC on ``hl_tx.dest`` (-23.5 requester, -16.9 bridge). The requester link passed again.
   * - 3
     - ``ret.tag`` 30 %, hold margin of 20 ps for the reorder buffer, ``hl_tx.dest`` 16 %
     - Pass: the requester reorder buffer, the bridge ingress, the completer and both tables. The requester ingress missed hold at BC by 16.9 ps, with hold repair stopped at its limit of 60 % more cells. The bridge link missed setup by 2.1 ps through the unit to ``cpl_data.ready``.
   * - 4
     - hold repair of the ingress allowed up to 100 % more cells, setup margin of 20 ps for the link
     - Both links pass. The requester ingress still missed hold by 16.9 ps, because repair kept the setup room of ``hl_tx.dest``.
   * - 5
     - ``hl_tx.dest`` 17 %
     - Both health managers pass. The requester ingress missed hold at BC by 9.0 ps.
   * - 6
     - hold margin of 20 ps for the ingress
     - The bridge ingress passes. The requester ingress misses hold at BC by 6.6 ps on ``hl_tx.dest``, its best figure.

The bridge build's reorder buffer was laid out in rounds 1 and 3. In round 3 it routed clean and missed setup at WC by 41.3 ps on ``alloc.rsv_avail``, whose hold padding took the room of its 27 % side, and hold at BC by 3.2 ps on ``alloc.local_valid`` (30 %). Both outputs come from flops, and synthesis leaves the ingress about 1,400 ps behind them, so widening both splits is the next step. It was not run, because it moves the ingress's constraints again.

Attempts on the earlier RTL
---------------------------

Every attempt below was made on the RTL before this candidate's, from the
same unit netlists. The first attempts used the settings of their time, before the
padding splits and the M5 fence. Most second attempts changed the settings
of one unit on the command line of the layout target, as listed, and the
later ones ran on the settings above, except that the fence covered the
mirrored columns only. The constraint runs of the link
interface and the completer (bridge build) prove the padding splits on
these netlists. They do not count as attempts, and both units were laid out again on
the netlists of this candidate.

.. list-table::
   :header-rows: 1

   * - Unit, build
     - Attempt
     - Settings
     - Outcome
   * - ``atl_health``, requester and bridge
     - 1
     - as above
     - pass in both builds
   * - ``atl_timeout``, requester and bridge
     - 1
     - as above
     - pass in both builds
   * - ``atl_link``, ``atl_regs``, ``atl_rsp_match``, requester
     - 1
     - as above
     - pass
   * - ``atl_regs``, ``atl_rsp_match``, bridge
     - 1
     - as above
     - pass
   * - ``atl_link``, bridge
     - 1
     - as above
     - routed clean, hold -46.6 ps at the fast corner (``inb.hdr[72]``),
       every other figure met
   * - ``atl_link``, bridge
     - 2
     - ``HOLD_SLACK_MARGIN=20``
     - routed clean, hold -55.4 ps at the fast corner (``inb.hdr[9]``, an
       output with 15 % of the period for our side), every other figure met
   * - ``atl_ort``, requester
     - 1
     - as above
     - routed clean, hold -1.8 ps at the fast corner (``tagstate.live[82]``),
       every other figure met
   * - ``atl_ort``, requester
     - 2
     - ``HOLD_SLACK_MARGIN=20``
     - pass: setup +19.5 ps and +307.7 ps, hold +51.8 ps and +14.0 ps at the
       slow and fast corner, no DRC violation, every net routed
   * - ``atl_ort``, bridge
     - 1
     - as above, without the hold margin
     - two router violations (end-of-line keep-out), hold -16.5 ps at the
       slow corner, every other figure met
   * - ``atl_completer``, bridge
     - 1
     - as above
     - routed clean, setup -2.2 ps at the slow corner (``inb.ready``), hold
       -61.2 ps at the fast corner (``cpl_data.sop``)
   * - ``atl_completer``, bridge
     - 2
     - ``SETUP_SLACK_MARGIN=30``, ``HOLD_SLACK_MARGIN=30``
     - routed clean, setup met (+23.4 ps), hold -84.6 ps at the fast corner
       (``cpl_data.beats_m1[0]``, an output with 15 % of the period for our
       side, so repair cannot pad it)
   * - ``atl_ingress``, requester
     - 1
     - as above
     - detailed routing left 218 violations at the macro pin columns, so the
       layout was not extracted. After global routing: setup -30.1 ps, hold
       -90.3 ps
   * - ``atl_ingress``, bridge
     - 1
     - as above
     - detailed routing left 25 violations at the macro pin columns, so the
       layout was not extracted. After global routing: setup -24.1 ps, hold
       -69.8 ps
   * - ``atl_rob``, requester
     - 1
     - as above
     - stopped in detailed routing at the sixth iteration with 4,034
       violations (3,954 at the fifth), no longer falling. After global
       routing: setup +0.4 ps, hold -79.5 ps
   * - ``atl_rob``, bridge
     - 1
     - as above
     - stopped in detailed routing at the sixth iteration with 4,543
       violations (4,349 at the fifth), no longer falling. After global
       routing: setup +0.5 ps, hold -138.4 ps
   * - ``atl_rob``, requester
     - 2
     - ``CORE_UTILIZATION_atl_rob=25``, ``PLACE_DENSITY_atl_rob=0.45``
     - detailed routing ended with 1,000 violations (392 at its best
       iteration), so the layout was not extracted. After global routing:
       setup -14.4 ps, hold -165.6 ps
   * - ``atl_ort``, bridge
     - 2
     - ``HOLD_SLACK_MARGIN_atl_ort=20`` (now in the settings), M5 fence over
       the mirrored pin columns, the splits now in force
     - routed clean, every net routed. Setup +7.4 ps and +273.9 ps, hold
       +31.9 ps and -36.5 ps (``tagstate.live[425]``) at the slow and fast
       corner. The worst setup end is ``tagstate.quarantined[175]``, so the
       table's side of that crossing (20 %) had no room left for the padding
       (8 min 50 s)
   * - ``atl_link``, requester
     - 2
     - the settings above (``HOLD_SLACK_MARGIN_atl_link=20``, the M5 fence,
       ``req_data.ready`` at 37 %), to check that it still passes
     - pass: setup +167.3 ps and +377.4 ps, hold +20.0 ps and +18.0 ps, no
       DRC violation, every net routed (1 min 53 s)
   * - ``atl_ingress``, requester
     - 1, repeated
     - as attempt 1, for the router's DRC report
     - the same 218 violations as attempt 1 (2 min 42 s)
   * - ``atl_ingress``, requester
     - 2
     - M5 fence over the mirrored pin columns, the splits now in force
     - routed clean, every net routed. Setup -0.9 ps at the slow corner
       (``hl_tx.dest[9]``) and +106.7 ps at the fast one, hold 0.0 ps and
       -69.3 ps (``hl_tx.dest[3]``). Hold also fails at the fast corner on
       ``hl_alloc.dest``, ``tx.req_tag``, ``tx_data.beats_m1`` and a few bits
       of ``tx_data.hdr`` and ``tx_hdr.hdr`` (4 min 20 s)
   * - ``atl_ingress``, bridge
     - 2
     - as the requester's attempt 2
     - routed clean, every net routed. Setup +9.4 ps and +100.8 ps, hold
       0.0 ps and -60.6 ps (``hl_tx.dest[0]``) at the slow and fast corner
       (4 min 0 s)
   * - ``atl_link``, bridge
     - constraint run 1
     - as attempt 1, repeated
     - routed clean. Setup +6.1 ps and +89.9 ps, hold +13.1 ps and -83.6 ps
       (``inb.hdr[4]``) at the slow and fast corner (7 min 28 s)
   * - ``atl_link``, bridge
     - constraint run 2
     - the splits now in force
     - routed clean. Setup +4.3 ps and +78.3 ps, hold +14.9 ps and -4.8 ps
       (``inb.data[139]``, an even crossing). ``inb.hdr`` now had +12.3 ps
       of hold and +167.7 ps of setup (3 min 18 s)
   * - ``atl_link``, bridge
     - constraint run 3
     - the splits now in force, ``HOLD_SLACK_MARGIN_atl_link=20``
     - pass: setup +12.4 ps and +89.9 ps, hold +21.4 ps and +16.6 ps, no
       DRC violation, every net routed (4 min 22 s)
   * - ``atl_completer``, bridge
     - constraint run 1
     - as attempt 1, repeated
     - routed clean. Setup +14.2 ps and +83.3 ps, hold +45.0 ps and
       -42.4 ps (``cpl_data.beats_m1[1]``) (13 min 39 s)
   * - ``atl_completer``, bridge
     - constraint run 2
     - the splits now in force
     - detailed routing left 33 violations at the pin column of one mirrored
       macro (``u_ctx`` row 0 column 0), so the layout was not extracted
       (8 min 14 s)
   * - ``atl_completer``, bridge
     - constraint run 3
     - the splits now in force, M5 fence over the mirrored pin columns
     - pass: setup +23.4 ps and +85.8 ps, hold +52.9 ps and +10.2 ps, no
       DRC violation, every net routed (6 min 38 s)

The reorder buffer did not route in its attempts. In both builds and at
both densities the router was left with about 4,000 violations at the pin
columns of its 50 macros, nearly all of them spacing to the macros' own M4
obstruction next to the pins, and the count had stopped falling. That was
the fault of pin access described above. With the mirrored columns fenced
a tuning run on the same netlist ended with 26 violations, and with every
column fenced it routed clean and met setup at both corners, missing hold
at the fast corner by 69.1 ps. After global routing and its repair, with
estimated parasitics, setup was met in the attempts (+0.4 ps requester,
+0.5 ps bridge) and hold was not (-79.5 ps and -138.4 ps).

The misses that remained after routing clean on the earlier RTL were nearly
all of one kind. An output fed from flops, with a small share of the period
on its side, needs the padding for the latency spread of ``clk_ports`` and
had no setup room for it. These were ``hl_tx.dest``, ``hl_alloc.dest``
(10 %) and ``tx.req_tag`` (15 %) of the ingress, ``tagstate.live`` (20 %) of
the table in the bridge build and ``alloc.rsv_avail`` (20 %) of the reorder
buffer, whose splits were widened for this candidate.

Routed netlist test
-------------------

``make gls_routed_<build>`` puts the routed netlists of the units under the
top of the build's hierarchical netlist from synthesis, in place of the
synthesized units, and runs the netlist tests of ``make gls_<build>`` on the
result, with the ASAP7 cell models and our macro models. The top keeps the
reset register and its tie cells as synthesized. The stitching script
(``syn/pnr/stitch_units.py``) fails unless every unit of the build has a
routed netlist that holds exactly one module of the unit's name, and unless
the top instantiates each of them. The layouts' filler, tap and decap cells
have empty models.

On the layouts of this candidate (the last layout of each unit, as in
Results) ``make gls_routed_requester`` passed both tests: every control
output was known after reset from X, and the traffic test matched the
reference model. ``make gls_routed_bridge`` passed both tests as well, with the
bridge build's reorder buffer from its layout that misses timing, which
the netlist test does not time.

What was run and what was not
-----------------------------

Every unit of both builds was laid out at full size on the RTL of this
candidate, from the netlists of ``make synth``, and 15 of the 17 pass at
both corners. The requester build's ingress misses hold at the fast corner
by 6.6 ps, and the bridge build's reorder buffer misses setup at the slow
corner by 41.3 ps and hold at the fast corner by 3.2 ps, both on outputs
that come from flops. Every unit's last layout used the settings and
constraints now in ``syn/pnr``, so both sides of every crossing come from
the same splits, which the crossing check of ``make pnr_table`` confirmed.

The two units that miss were also laid out at a reduced size, with their own
parameters overridden at synthesis (``make synth_reduced_<build>_<unit>``
and ``make layout_reduced_<build>_<unit>``): the requester build's ingress
with ``WBUF_BEATS=16`` and the bridge build's reorder buffer with
``NUM_TAGS=128 NUM_SLOTS=128``.

.. list-table::
   :header-rows: 1

   * - Unit, build, size
     - Cells (synthesis, layout)
     - Macros
     - Core (um²)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Result
   * - ``atl_ingress``, requester, ``WBUF_BEATS=16``
     - 19,912, 41,940
     - 27
     - 24,999
     - +15.0
     - +40.8
     - +55.4
     - -25.9
     - 0
     - fails hold at BC
   * - ``atl_rob``, bridge, ``NUM_TAGS=128 NUM_SLOTS=128``
     - 132,910, 162,510
     - 8
     - 58,316
     - +22.2
     - +40.9
     - +68.7
     - +25.9
     - 0
     - pass

The reduced reorder buffer has 8 macros instead of 50 and passes. Its ports
keep their full widths, because the interfaces take their widths from the
package. The reduced ingress keeps its 27 macros, because its write buffer
of 16 beats still takes the same 32-word macros, and misses hold on the
same kind of output as at full size. Its hold miss is a matter of the port's share of the period,
not of the unit's size.

Every routed unit netlist was checked for equivalence with its RTL (see the
synthesis and timing notes), and the routed netlist test was run on both
builds. ``make pnr`` itself was not run as one command. Its layouts were run
with ``make layout_<build>_<unit>`` on the netlists of one ``make synth``,
and its table with ``make pnr_table``.

Note that the layouts keep every intermediate step of the flow, several GB
per large unit, so ``build/pnr`` of both builds takes about 40 GB while they
run. The intermediate databases of a finished layout can be deleted.
