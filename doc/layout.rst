Layout
======

Both builds are laid out unit by unit. Each unit is placed and routed alone
from its module of the hierarchical netlist that ``make synth`` writes
(``build/synth/<build>/units/<unit>.v``), with one flow configuration
(``syn/pnr/config.mk``) and one constraint file (``syn/pnr/atl_layout.sdc``)
for every unit. The requirements allow this for a block past 40,000 cells,
and ``make synth`` gives about 426,000 cells and 121 macros in the
requester build and 542,000 cells and 161 macros in the bridge build. The
units are those of the synthesis notes (Synthesis and timing, Unit
hierarchy). The reset register and the tie cells stay at the top of each
build and are not laid out.

No unit netlist is the same in both builds, so each of the 17 units (eight
in the requester build, nine in the bridge build) is laid out separately.
``PNR_SHARED_UNITS`` in the Makefile can name a unit whose two netlists are
equal, and the bridge build then takes the requester's layout after a byte
compare of the netlists. It is empty.

Running it
----------

.. csv-table::
   :header: Target, What it does
   :delim: |

   ``make layout_<build>_<unit>`` | lays out one unit from the netlist that ``make synth`` left, in an empty folder ``build/pnr/<build>/<unit>``, and writes the routed netlist ``<unit>.v`` and the figures ``summary.txt`` there
   ``make layout_<build>`` | lays out all units of one build, then prints the table of that build
   ``make pnr_table`` | prints one table of all units of both builds, checks the crossings between units, and fails unless all units pass
   ``make pnr`` | runs ``make synth``, then the 17 layouts, three at a time (``PNR_JOBS``) with four threads each (``PNR_CORES``) and the largest first, then ``make pnr_table``
   ``make layout_reduced_<build>_<unit>`` | lays out a unit synthesized at reduced size (Synthesis and timing, Units at reduced size) into ``build/pnr/<build>/<unit>_reduced``
   ``make equiv_run_<build>_<unit> NETLIST_<build>=build/pnr/<build>/%/%.v`` | proves the routed netlist of one unit equal to its RTL (``make equiv_<build>`` runs them all)
   ``make gls_routed_<build>`` | puts the routed units under the top of the build's synthesized netlist and runs the netlist tests of ``make gls_<build>`` on the result

A unit passes when every net is routed, the router leaves no DRC violation,
neither corner has negative setup or hold slack after extraction of the
routed layout, and each port but the clock has a min and a max delay.
``syn/pnr/signoff.tcl`` writes the worst setup and hold end at each corner,
the count of signal nets without a wire, and the port delays as the timer
holds them. ``syn/pnr/pnr_report.py`` reads these and the router's DRC
count, and fails on a missing report, a missing corner or a value it cannot
read.

The same script checks the crossings. For each net between two units in
``build/synth/<build>/unit_nets.tsv``, the driver's output delay and the
receiver's input delay, as the two layouts' timers hold them, must add up to
the period. This catches a unit laid out under older splits than its
neighbour.

``make gls_routed_<build>`` stitches with ``syn/pnr/stitch_units.py``, which
fails unless each unit of the build has a routed netlist holding one
module of the unit's name and the top instantiates each of them. The top
keeps the reset register and tie cells as synthesized, and the filler, tap
and decap cells get empty models. Note that a layout keeps each
intermediate step of the flow, several GB for a large unit, so
``build/pnr`` of both builds takes about 40 GB. The intermediate databases
of a finished layout can be deleted.

Constraints
-----------

The clock is the 3,000 ps clock of synthesis on ``clk``. Every other port
has its delays on a virtual copy of it, ``clk_ports``. The min delay is 0
on all ports, because a neighbour's flop may sit right at the pin. The max
delays depend on what the port connects to.

.. csv-table::
   :header: Port of a unit, Max input or output delay
   :delim: |

   Wired to a port of the block (by pattern for each unit, as in synthesis) | 1,200 ps (40%)
   ``rst_n``, from the unit's copy flop of the reset register | 600 ps (20%)
   ``port_en``, gated at the top from the block's ``rst_n`` (Synthesis and timing, Port budgets of the units) | 1,700 ps
   Between two units | 1,500 ps (50%)
   Between two units, uneven split | the driver's share as the receiver's input delay, the rest as the driver's output delay

The uneven splits are listed in the constraint file, one row for each
crossing with the driver, the receiver, both port names, the driver's share
in percent and a reason. A driver port with several receivers takes the
largest output delay of its rows. The reasons are these.

.. csv-table::
   :header: Reason, Meaning
   :delim: |

   ``receiver`` | the driver sends from flops into deep logic at the receiver (``cfg`` into the ingress aperture subtract gets 10%)
   ``driver`` | the driver's logic is deep and the receiver registers the signal (the completer's event pulses, 77%)
   ``through`` | the path also passes straight through one of the two units, and the split leaves each unit on it the same margin
   ``padding`` | one side has flops at the port and must also hold the hold padding that repair adds at them (``inb.hdr`` from the link interface to the completer gets 25%, and the completion codes into the reorder buffer get 75%, which leaves the buffer 750 ps)

The shares start from the splits of synthesis (Synthesis and timing, Port
budgets of the units), rounded. A padding share also leaves the side with
the flops room for the hold buffers that repair adds there.

Port clock latency
~~~~~~~~~~~~~~~~~~

The latency of ``clk_ports`` follows the arrival of the unit's clock tree
from the floorplan on, set by a hook of the flow (Tool flow, Layout), as if
the flops on the far side of each port sat on a tree like ours. It is one
latency for both corners, from the soonest arrival at the fast corner to the
latest at the slow one, so the port checks are the harder ones at both
corners. We would rather have it follow each corner alone, but the stock
flow times both corners in one mode. A latency given separately for min and
max does not help either, because the timer applies it by early and late
arrival alone, and setup at an output still takes the soonest arrival.

The spread therefore stays, and hold repair must cover it. A flop that feeds
an output needs about the spread less its clock-to-output delay as padding
at the fast corner, and the hold buffers that make it up are about 2.5 times
slower at the slow corner, where they count against setup. That is why an
output fed from flops needs a larger share than its logic alone would ask
for. In the layouts of ``make pnr``, the hold buffers on the fastest path
from such a flop to its output add a median of 76 ps to 150 ps at the fast
corner in most units. The response matcher and the registers, whose clock
trees are the shortest, need at most about 30 ps. The reorder buffer, whose
tree is the deepest, needs a median of 222 ps in the bridge build and 241 ps
in the requester build, and up to 283 ps on its AXI read data.

An input that a unit registers at its pin needs padding too, about its own
tree's arrival at the slow corner less the port clock's soonest arrival
(some 250 ps at the slow corner in the reorder buffer), and that padding
counts against setup at the fast corner, where the port clock's latest
arrival launches the input.

The constraint file has one timing exception. A path straight through a
unit, from an input to an output, is checked against the period less its
input and output delays, without the latency of ``clk_ports``
(``set_max_delay`` of one period and ``set_min_delay`` of 0, both with
``-ignore_clock_latency``). Such a path starts and ends at flops of other
units, whose port checks already cover their trees. Timed against the
virtual clock it would lose the whole latency spread from its setup time and
need as much again as min delay. The file also caps the fanout of all nets
at 32, so that the layout builds a tree for the few wide enables that
synthesis left on one driver (the link's receive queue enables reach about
600 macro pins).

Floorplan and settings
----------------------

All units run the stock flow for ASAP7 with the settings below. A setting
``X`` can be given for one unit as ``X_<unit>``, or for the layout of one build of a unit as ``X_<unit>_<build>``, in ``syn/pnr/config.mk``.

.. csv-table::
   :header: Setting, Value, Reason
   :delim: |

   ``CORNERS`` | ``WC BC`` | Setup and hold are signed off at the slow (0.63 V, 100 C) and the fast (0.77 V, 25 C) corner. ``WC_LIB_FILES`` and ``BC_LIB_FILES`` add the macro libraries, which have one Liberty file each, so the macros time the same at both.
   ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS`` | ``fakeregfile_128x64``, ``fakeregfile_64x64``, ``fakeregfile_32x46``, ``fakeram_512x8`` | The macros that the RAM wrappers pick in either build.
   ``GDS_ALLOW_EMPTY`` | ``fake.*`` | The platform has abstracts of these macros but no GDS.
   ``CORE_UTILIZATION`` | 40%, 35% for ``atl_rob``, 30% for ``atl_ort``, ``atl_ingress`` and ``atl_link`` | Leaves the rows room for hold buffers.
   ``CORE_MARGIN`` | 2 um | The ports sit on the die edge, and the units are small enough to need no ring.
   ``IO_PLACER_H``, ``IO_PLACER_V`` | M4 and M5, for ``atl_link`` M4 and M6, M5 and M7 | The link interface has 6,574 ports. On two layers each way its die is sized by its cells, not by its pins.
   ``MACRO_PLACE_HALO``, ``MACRO_ROWS_HALO_X`` | 10 um by 4 um, rows 10 um clear of a macro's sides | Keeps the channel in front of the pin column free of cells and rows.
   ``POST_MACRO_PLACE_TCL`` | ``syn/pnr/macro_grid.tcl`` | Snaps each macro to the M5 track grid.
   ``IO_CONSTRAINTS`` | ``syn/pnr/clock_pin.tcl`` | Places ``clk`` on M5 at the middle of the top edge. Left to the pin placer it can land near a corner, and the deeper tree from there widens the port clock's latency spread, which every port's hold padding must cover.
   ``PRE_GLOBAL_ROUTE_TCL``, ``MACRO_PIN_FENCE`` | ``syn/pnr/macro_pins.tcl``, ``all`` | Fences the macro pin columns on M5.
   ``PLACE_DENSITY``, ``CELL_PAD_IN_SITES_GLOBAL_PLACEMENT`` | 0.60, 0.50 for ``atl_rob``, ``atl_ort`` and ``atl_ingress``, 1 site | Lower density where the macros crowd the routing, and one site of padding to spread the small cells of wide selects.
   ``GLOBAL_PLACEMENT_ARGS`` | ``-routability_target_rc_metric 0.7 -routability_max_inflation_ratio 5`` | Swells the cells of crowded areas until the busiest 1% of the routing grid is at 70% of its capacity.
   ``POST_CTS_TCL``, ``HOLD_BUFFER_PERCENT`` | ``syn/pnr/hold.tcl``, 60%, 100% for ``atl_ingress`` | Hold repair after the clock tree may add buffers up to this share of the cells.
   ``HOLD_SLACK_MARGIN`` | 0, 20 ps for ``atl_ort``, ``atl_link``, ``atl_rob``, ``atl_ingress`` and ``atl_health``, 60 ps for ``atl_completer`` | Routing after repair takes a few picoseconds of hold back from these units. The completer's ``cpl_data`` outputs take the most padding, and routing moves the port clock's latest arrival on by some 17 ps after repair.
   ``SETUP_SLACK_MARGIN`` | 0, 20 ps for ``atl_completer`` and ``atl_link`` | Routing leaves a path straight through each of these units a few picoseconds short of setup unless repair aims past zero.
   ``POST_FINAL_REPORT_TCL`` | ``syn/pnr/signoff.tcl`` | Writes the sign-off reports.

Macro pins
~~~~~~~~~~

Each macro has its pins on M4 in one column along a side (209 pins on the
33.6 um side of a ``fakeregfile_128x64``). The halo keeps the 10 um in front
of that column free of rows, so free of rails and of the vias from the rails
up to the M5 straps, for the wires out of the pins. Two hooks then keep the
router clear of the pins. ``macro_grid.tcl`` moves each macro by at most
half a track so that an M5 track lies 1 nm inside the edge of its pin
column, because at other offsets the router leaves two violations at each
supply stub next to a connected pin. ``macro_pins.tcl`` puts an M5 blockage
as wide as a supply strap (0.12 um) over the pin column of each macro that
no strap already covers. Where a free M5 track crosses a pin column, the
router drops its via onto the pin and pads the M4 around it towards lower
x. On a macro mirrored in x that pad lands on the macro's own obstruction
and supply stubs, and the router does not clear it. With the fence, each pin
is reached on M4 first. ``MACRO_PIN_FENCE_<unit> = mirrored`` fences the
mirrored macros only.

Hold repair
~~~~~~~~~~~

Hold repair needs more room than usual. All ports have a min delay of 0
against ``clk_ports``, whose latency spans both corners, so every path from
an input into a register needs up to that spread as delay. In a unit with
thousands of ports that takes more buffers than the flow's limit of a
fifth of the cells, so ``hold.tcl`` repairs again after the clock tree with
up to ``HOLD_BUFFER_PERCENT`` of the cells. If repair stops short, the flow
carries on with the buffers placed so far and the sign-off reports decide.

Results
-------

The figures come from one run of ``make pnr`` on a fresh clone, which
synthesized both builds and laid out every unit on those netlists. Slacks
are the worst end at each corner after extraction, in ps.
All 17 layouts pass at full size with the configuration and the constraint
file as they stand. The crossing check passed in both builds, on 8,175
crossings of the requester build and 9,899 of the bridge build.

.. csv-table:: Unit layouts at full size (``make pnr``)
   :header: Unit, Build, Cells, Macros, Core (um²), Setup WC, Hold WC, Setup BC, Hold BC, DRC, Unrouted, Result
   :delim: |

   ``atl_ingress`` | requester | 38,986 | 27 | 25,826 | +25.7 | +18.2 | +90.0 | +17.1 | 0 | 0 | pass
   ``atl_ort`` | requester | 70,752 | 12 | 30,178 | +30.2 | +42.8 | +191.6 | +16.8 | 0 | 0 | pass
   ``atl_timeout`` | requester | 95,208 | 8 | 26,895 | +8.0 | +33.2 | +274.6 | +5.9 | 0 | 0 | pass
   ``atl_health`` | requester | 98,603 | 0 | 25,342 | +65.1 | +58.4 | +260.0 | +30.4 | 0 | 0 | pass
   ``atl_rsp_match`` | requester | 7,165 | 0 | 1,280 | +216.1 | +28.3 | +348.3 | +9.7 | 0 | 0 | pass
   ``atl_rob`` | requester | 218,850 | 50 | 108,042 | +41.8 | +42.4 | +126.6 | +22.6 | 0 | 0 | pass
   ``atl_link`` | requester | 34,909 | 24 | 13,883 | +35.1 | +20.5 | +171.4 | +19.4 | 0 | 0 | pass
   ``atl_regs`` | requester | 12,811 | 0 | 3,351 | +28.0 | +31.2 | +199.8 | +8.0 | 0 | 0 | pass
   ``atl_ingress`` | bridge | 40,763 | 27 | 25,774 | +25.0 | +28.7 | +89.7 | +13.6 | 0 | 0 | pass
   ``atl_ort`` | bridge | 69,683 | 12 | 30,187 | +26.3 | +44.3 | +220.8 | +22.7 | 0 | 0 | pass
   ``atl_timeout`` | bridge | 91,593 | 8 | 26,878 | +22.8 | +37.3 | +301.9 | +7.9 | 0 | 0 | pass
   ``atl_health`` | bridge | 100,453 | 0 | 25,575 | +151.9 | +61.4 | +310.9 | +15.8 | 0 | 0 | pass
   ``atl_rsp_match`` | bridge | 6,290 | 0 | 1,280 | +233.3 | +28.2 | +348.1 | +8.9 | 0 | 0 | pass
   ``atl_rob`` | bridge | 213,777 | 50 | 108,060 | +134.2 | +18.2 | +169.6 | +19.2 | 0 | 0 | pass
   ``atl_link`` | bridge | 62,255 | 54 | 29,136 | +28.3 | +18.7 | +151.7 | +21.0 | 0 | 0 | pass
   ``atl_regs`` | bridge | 12,750 | 0 | 3,323 | +29.8 | +35.5 | +200.6 | +7.0 | 0 | 0 | pass
   ``atl_completer`` | bridge | 163,122 | 10 | 43,278 | +46.4 | +71.3 | +180.6 | +10.4 | 0 | 0 | pass

The reduced-size targets (``make synth_reduced_<build>_<unit>``, ``make
layout_reduced_<build>_<unit>``, ``make equiv_reduced_<build>_<unit>``) stay
for a unit that cannot be laid out at full size. Every unit passes at full
size, so they were not run on this RTL.

Routed netlist checks
---------------------

Each routed unit netlist was proved equal to its RTL with ``EQUIV_THREADS``
of 2 and several jobs sharing the machine. The top module is that of
``make synth``, with the units as boxes, and the references are those of the
same ``make synth`` run.

.. csv-table:: Equivalence of the routed units (``make equiv_run_<build>_<unit> NETLIST_<build>=build/pnr/<build>/%/%.v``)
   :header: Unit, Requester build, Bridge build
   :delim: |

   ``atl_ingress`` | equivalent (110 s, 0.2 GB) | equivalent (146 s, 0.2 GB)
   ``atl_ort`` | equivalent (976 s, 1.4 GB) | equivalent (930 s, 1.5 GB)
   ``atl_timeout`` | equivalent (320 s, 1.1 GB) | equivalent (325 s, 1.1 GB)
   ``atl_health`` | equivalent (1,318 s, 1.5 GB) | equivalent (1,374 s, 1.4 GB)
   ``atl_rsp_match`` | equivalent (2 s, 0.1 GB) | equivalent (2 s, 0.1 GB)
   ``atl_rob`` | equivalent (1,533 s, 2.0 GB) | equivalent (1,608 s, 2.2 GB)
   ``atl_link`` | equivalent (12 s, 0.1 GB) | equivalent (19 s, 0.2 GB)
   ``atl_regs`` | equivalent (9 s, 0.1 GB) | equivalent (12 s, 0.1 GB)
   ``atl_completer`` | none | equivalent (596 s, 0.9 GB)
   top module (units as boxes) | equivalent (2 s, 0.1 GB) | equivalent (2 s, 0.1 GB)

``make gls_routed_requester`` and ``make gls_routed_bridge`` pass both
netlist tests on the builds stitched from these layouts. All control outputs
are known after reset from X, and the traffic test matches the reference
model.

The layouts, these proofs and the routed netlist tests were run on the RTL
before the local signals of the reorder buffer's list were renamed to whole
words. ``make synth`` gives the same unit netlists for that RTL and this one,
so the layouts stand for this RTL. The requester build's routed reorder
buffer was also proved equal to this RTL. The bridge build's was not checked
again, and the known-issues list says so.
