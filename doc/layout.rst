Colima-PMC layout
=================

The block is laid out with the OpenROAD flow scripts on ASAP7 (RVT cells,
fakeram7 and fakeregfile macros) at 320 MHz, a 3,125 ps period on ``i_clk``.
One flow run holds about 60,000 cells in the build machine's 18 GB, and the
large build is far past that, so the block is laid out one unit at a time.
Each unit is synthesized alone as the top module and taken through the whole
flow, from synthesis to the final report. Every run reads the same
configuration (``syn/config.mk``, in which ``SYNTH_TOP`` names the unit) and
the same constraints (``syn/constraint.sdc``). The top level, that is the
wiring between the units and the sixteen host ports together, is not laid out.

``make pnr-<unit> BUILD=<folder>`` lays out one unit under ``<folder>/pnr``.
``PNR_STEP`` names the flow target to stop at (``synth`` stops after
synthesis), and a later run continues from there. ``make pnr`` runs every unit
in the order of the table below, two at a time under ``make -j2``, and then
``scripts/pnr_report.py``. The report prints one line per unit and fails when
a report, a section of a report or a parsable line is missing, or when a unit
misses the passing condition. The target is not part of CI.

``make pnr-retime-<unit>`` times a routed unit again on its extracted
parasitics under the current ``syn/constraint.sdc``, for a change of the
constraints that leaves the layout as it is. It keeps the flow's own report as
``6_layout_flow.rpt`` and prints the unit's line of the report.

Units
-----

=====================  ===========================  ===========================  ==============================================
Unit                   Parameters                   Floorplan                    Contents
=====================  ===========================  ===========================  ==============================================
``clm_maint``          large build                  40% utilization              maintenance engine and its walkers
``clm_qos``            ``NUM_PORTS`` 2              40% utilization              token buckets, load levels and two port arbiters
``clm_mgmt``           small build                  130 um die, 4,200 pins       APB mailbox, command engine, error log and configuration
``clm_ret_xbar``       small build                  100 um die, 3,254 pins,      return crossbar (memory ports to hosts)
                                                    line pins grouped by bit
``clm_pull_net``       small build                  110 um die, 3,512 pins       write-data pull network (hosts to memory ports)
``clm_extent_map``     large build                  55% utilization, two         forward maps and ownership table in 24
                                                    macro rows                   ``fakeram7_2048x39`` macros
``clm_tracker``        ``NUM_HOSTS`` 16             40% utilization              memory port tracker
``clm_mem_port_wr``    ``DEV_AW`` 42                40% utilization              memory port write path
``clm_mem_port_ret``   ``NUM_HOSTS`` 16             35% utilization              memory port read buffer and return path
``clm_host_rd``        large build                  36% utilization              host port read path with its ID chains and reorder buffer
``clm_host_wr``        ``NUM_PORTS`` 8              40% utilization              host port write path with its ID chains and write buffer
``clm_host_order``     large build                  40% utilization              ID chains of one direction (also inside the two above)
``clm_host_req``       large build                  40% utilization              host port input registers, channel turn and tag allocation
``clm_host_decode``    ``FMAP_ENTRIES`` 2048        40% utilization              host port burst, window and extent decode
``clm_host_lists``     ``NUM_PORTS`` 2,             40% utilization              host port request lists per memory port
                       ``DEV_AW`` 42
=====================  ===========================  ===========================  ==============================================

Six of the eight top-level units do not fit one flow run at the large build's
sizes. Synthesized alone at full size by the first step of ``make pnr-<unit>``
(commit 0d744c6), the memory port comes to 74,336 cells, QoS to 80,813,
management to 95,103, the pull network to 110,602, the return crossbar to
134,370 and one host port to 173,156 (16,660 flip-flops and 21 fakeregfile
macros). QoS is laid out with two memory ports, so that each of its port
arbiters keeps all 16 hosts and its full logic depth. Management, the
crossbar and the pull network are laid out at the small build's parameters.

The memory port and the host port are laid out as their own blocks, each with
the parameters that a large-build memory port or host port passes it. The
ports' own logic (stage registers, the host port's request information RAM)
and the wiring between their blocks are not laid out. The read and write paths
each contain a ``clm_host_order``, which is also laid out alone. The channel
map (``clm_chan_map``) has no register, so it is timed only inside the host
port. The block sizes below come from the synthesis step of ``make
pnr-<unit>`` and include the macros.

=====================  =====================  =========================  =======
Block                  Cells after synthesis  Macros                     Commit
=====================  =====================  =========================  =======
``clm_tracker``        26,898                 none                       8cf616f
``clm_mem_port_wr``    16,347                 none                       8cf616f
``clm_mem_port_ret``   8,065                  8 ``fakeregfile_64x64``    d5b01c1
``clm_host_rd``        31,862                 8 ``fakeregfile_64x64``    711f5ae
``clm_host_wr``        38,233                 9 ``fakeregfile_64x64``    711f5ae
``clm_host_order``     5,658                  none                       711f5ae
``clm_host_req``       9,643                  none                       711f5ae
``clm_host_decode``    7,877                  none                       711f5ae
``clm_host_lists``     79,765                 2 ``fakeregfile_128x64``   711f5ae
=====================  =====================  =========================  =======

The tracker has changed since commit 8cf616f (commit 7f3ea14 adds the granted
host and its list head's epoch to the ports between it and the return path).

Constraints
-----------

One clock, ``clk``, is defined on ``i_clk`` with a period of 3,125 ps. Each
unit is constrained as if it sat between registered neighbors. A
register-to-register path between two units gets 40% of the period in the
driving unit, 20% in the repeated top-level wire and 40% in the receiving
unit, and the port delays follow from that split.

==============================  ===============================  =============================================
Delay                           Value                            Reason
==============================  ===============================  =============================================
Input, maximum                  1,875 ps (60%)                   the neighbor's 40% from its register plus 20% of wire
Input, minimum                  30 ps                            the fastest flop's clock-to-output at the fast corner, driving an abutting wire
Output, maximum                 1,875 ps (60%)                   20% of wire plus the neighbor's 40% to its register
Output, minimum                 -50 ps                           the receiving register's hold time and the skew allowed
                                                                 between the clock trees of two units at the fast corner
Input to output (feedthrough)   1,250 ps (40%) inside the unit   one unit share, for a crossbar or grant path between registered ports
Input drive                     ``BUFx4_ASAP7_75t_R``            the last repeater of the top-level wire
Output load                     10 fF                            about 50 um of M4 to the wire's first repeater (0.17 fF per um)
                                                                 and that repeater's input pin, rounded up
==============================  ===============================  =============================================

Every port delay is taken from the clock pin of one of the unit's own
registers (``-reference_pin``), the first by name, so that every flow step
uses the same pin. On the chip a neighbor's registers sit behind a clock tree
balanced to the unit's own. Before clock tree synthesis the pin has the ideal
clock, and the delays count from the clock edge. After it, each corner's
propagated clock arrival at the pin stands for the neighbor's insertion delay
at that corner, so a port path carries about the same insertion delay at
both of its ends. One early and late pair of latencies on a virtual clock
cannot model the slow and the fast corner at once. Because an input's minimum
delay arrives with that clock as well, hold repair does not have to delay the
inputs by the insertion delay, and the flow's own hold repair is used with
plain buffers. A unit needs at least one register to be constrained this way.

A feedthrough path is the only timing exception. It is written as a maximum
delay of 5,000 ps from the inputs to the outputs, which counts both port
delays, so that the unit keeps 1,250 ps between its pins. The exception holds
only where both neighbors register the ports at either end of the path. The
feedthrough is timed on a virtual clock (``clk_feedthrough``) that carries the
same port delays without the reference pin, and paths between it and ``clk``
are false. On ``clk`` the input delay of such a path would carry the reference
pin's propagated arrival and its output delay would not, so after clock tree
synthesis the path would lose the insertion delay at the slow corner (260 ps
on the QoS zero-fill grant to ``o_alloc``) and gain it in hold at the fast
corner.

The return path crosses three units within one cycle twice: the read line
from the memory port through the crossbar's multiplexer into the host port's
read path, and the crossbar's grant through the return lists' head select into
the tracker's frees. The units at both ends keep their 40% and the top-level
wires their 20%, and the steps between them are given the rest, so that each
path adds up to one period. The read line's share in the memory port covers
the read buffer macro's 218 ps from its clock. The return lists and the
tracker sit side by side in the memory port, and the wire between them is
given 10%.

==========================  ===================================  ==============================================================
Path                        Shares of the period                 Constraints
==========================  ===================================  ==============================================================
read line                   memory port 12.5%, wire 20%,         ``clm_mem_port_ret`` ``o_ret*`` output delay 2,734.4 ps,
                            crossbar 7.5%, wire 20%,             ``clm_ret_xbar`` ``i_ret*`` to ``o_host_*`` within 234.4 ps,
                            read path 40%                        ``clm_host_rd`` ``i_ret*`` input delay 1,875 ps
return grant                crossbar 10%, wire 20%,              ``clm_ret_xbar`` ``o_gnt_*`` output delay 2,812.5 ps,
                            return lists 20%, wire 10%,          ``clm_mem_port_ret`` ``i_ret_gnt_*`` input delay 937.5 ps and
                            tracker 40%                          to ``o_free_*`` within 625 ps,
                                                                 ``clm_tracker`` ``i_ret_free_*`` input delay 1,875 ps
==========================  ===================================  ==============================================================

The crossbar makes each grant a cycle ahead, on the lines that every memory
port will hold when the grant reaches it. It forms them from the ports'
registered ready and single-line flags, the line each port fills (whose host
the memory port registers at the R handshake) and its own registered grant,
and sends the grant and the data select from registers. The grants are those
that the crossbar would make on the ports' lists in the cycle of the grant.
The return lists keep each head's successor and the fields of each head line
in registers, so a grant only selects among registers. The crossbar sends each
port's grant both as a host index and one-hot, and the return lists select the
head line with the one-hot bits, so no grant wire loads a whole multiplexer.

The admissions of QoS (``o_adm_valid``, ``o_adm_last``) end in registers in the
host port, and its zero-fill grant (``o_zero_grant``) ends in a register in
each zero-fill walker. The request lists, the fence counts and the walkers take
these registered inputs into their state one cycle later. The heads, queued
lines and zero-fill lines that QoS arbitrates on leave the host port and the
maintenance engine from registers through one two-input multiplexer, which
the registered admission or grant selects, so QoS sees the same heads in the
same cycles as if the state had been updated at once.

The pull network grants from registers, one cycle ahead, on the memory ports'
registered requests, and the host write buffers are read from that grant. The
extent map's lookup ready, the maintenance engine's operation ready and
management's done ready leave their units from registers, and the host port's
busy bits enter the maintenance engine straight into registers. ``make elab``
checks these ports and the return grant with ``scripts/unit_paths.tcl``, which
fails where a path from any input of the unit reaches one of them.

The QoS allocation (``o_alloc_valid``, ``o_alloc``) is the one feedthrough
whose receiver still uses it before a register: it enters the tracker's hazard
check, entry state and AR register in the same cycle. In synthesis of the
whole design the path from a host's queue head through QoS to the tracker's
issue state was the worst between registers, with 608.5 ps of slack in the
large build (commit 972ff86, no wire delay), so it uses 2,516.5 ps, and with
the two top-level wires of 625 ps it needs 3,766.5 ps, 641.5 ps more than the
period. The unit layouts do not cover it.

A feedthrough bit must take at least 20 ps at the fast corner, the output
minimum less the input minimum. With no input minimum, every bit of a
crossbar needed a hold buffer, which passed the resizer's limit of buffers
per repair on the return crossbar (1,794 buffers, 1,990 failing endpoints).
The input minimum is the clock-to-output of DFFHQNx1, the platform's fastest
flop, at the fast corner (32.2 ps at its smallest load and input slew).

Flow settings
-------------

The flow times the slow corner (``WC``, SS cells at 0.63 V and 100 C) and the
fast corner (``BC``, FF cells at 0.77 V and 25 C). Hold is repaired after
clock tree synthesis and again after global routing. The layout settings of
``syn/config.mk`` are listed below.

=================================================  ===========================  ===============================================
Setting                                            Value                        Reason
=================================================  ===========================  ===============================================
``SETUP_SLACK_MARGIN``, ``HOLD_SLACK_MARGIN``      20 ps                        repair works on estimated parasitics, the
                                                                                final timing on extracted ones
``CORE_UTILIZATION``, ``CORE_MARGIN``              40%, 2 um                    units sized by their cells, in a square core
``PLACE_DENSITY``                                  0.5
``UTILIZATION_clm_extent_map``                     55%                          a 389 um core, which leaves a 40 um channel
                                                                                between the two macro rows (9 um at 65%)
``UTILIZATION_clm_host_rd``                        36%                          the power grid's channels between the reorder
                                                                                buffer macros (PDN-0179 at 40%)
``UTILIZATION_clm_mem_port_ret``,                  35%, ``syn/fastroute.tcl``   the return path's global route, over capacity
``FASTROUTE_TCL_clm_mem_port_ret``                                              at the platform's 25% layer reserve (111
                                                                                overflows at 40%, 66 at 35%), keeps 15%
``PIN_DIE_<unit>``                                 100 to 130 um                units whose pins need more edge than their
                                                                                cells need area
``MACRO_PLACE_HALO``                               2 um
``MACRO_PLACEMENT_TCL``, ``IO_CONSTRAINTS``        extent map, and the return   see Extent map macros and Return crossbar
                                                   crossbar's pins              pins
``NUM_CORES``                                      3                            two or three units are laid out at once
``POST_FINAL_REPORT_TCL``                          ``syn/pnr_final.tcl``        cells, slack and routing per corner for
                                                                                ``scripts/pnr_report.py``
``GDS_ALLOW_EMPTY``                                ``fake.*``                   the fakeram7 and fakeregfile macros have no GDS
=================================================  ===========================  ===============================================

A pin die is square and sized for the unit's pins, placed two tracks apart on
M4 and M5 on all four sides, with a fifth of the edge left for corners and
power straps. Its core lies 2 um inside the die. The return path's 2,303 pins
need a 69 um die, and 40% utilization gives its cells an 88 um one, so it has
no pin die. QoS's 3,184 pins need a 100 um die, and its two ranked port
arbiters put its cells at 5,047 um2 after synthesis, 55% of that die, which
left 12,656 routing violations after the first detailed-routing pass. At 40%
utilization its die is about 116 um, so it has no pin die either.

Return crossbar pins
--------------------

Each bit of the return line runs from every memory port's ``i_ret`` through
one multiplexer to every host's ``o_host_ret``, within the crossbar's 7.5% of
the period. With the flow's own pin placement the two ends of a bit can sit on
opposite sides of the 100 um die, and after the return rounds were added the
worst such bit missed by 2.0 ps at the slow corner. ``syn/ret_xbar_pins.tcl``
therefore keeps the pins of one bit (two inputs and four outputs in the small
build) together in one group on the edge.

Extent map macros
-----------------

The extent map's 24 ``fakeram7_2048x39`` macros (16 forward maps and 8
ownership banks) are nearly all of its area. ``syn/extent_map_macros.tcl``
places them in two rows, in the order that the flow's macro placer chose for
them, with the clock and address end of every macro facing the channel between
the rows. The bottom row holds six forward maps and the eight ownership banks,
and the top row the other ten forward maps. Each row stands 8 um off the core
edge. The strip between a row and the edge holds the output buffers of
``o_lk_entry``, and ``syn/extent_map_pins.tcl`` places the 17 pins of each
host's entry on that edge, within the width of its forward map at the
read-data end. Without the strip the only cells near a macro are in the
channel, and the lookup data would run the length of the macro to the channel
and back to its pin. ``syn/extent_map_rows.tcl`` holds the two rows, the
macro size (20.33 um by 166.6 um) and the 2 um halo for both scripts. The
clock pin is placed by the flow with the other pins.

Passing condition
-----------------

A unit passes when every net is routed, the detailed router reports no
violation, and the worst setup and hold slack are not negative at either
corner, all on the final database with extracted parasitics.

Results
-------

The figures are those of ``make pnr-<unit>``, printed by
``scripts/pnr_report.py``, with the commit of the run. Cells exclude fillers,
tap cells and end caps, and slack is in ps. The report also gives the cell and
macro area, the run time and the peak memory. The first table holds the runs
under the current constraints, each from a copy of the commit named whose RTL
of that unit, and whose constraints for it, are those on main.

.. csv-table::
   :header: Unit, Size, Cells, Setup WC / BC, Hold WC / BC, "DRC, unrouted", Result, Laid out at

   ``clm_maint``, large build, "13,108", 250.7 / 770.0, 48.6 / 25.3, "0, 0", pass, 1a0fbeb
   ``clm_qos``, "16 hosts, 2 memory ports", "42,953", 19.5 / 650.1, 45.7 / 27.2, "0, 0", pass, 1cb27e2
   ``clm_mgmt``, small build, "43,627", 34.1 / 632.2, 56.6 / 5.1, "0, 0", pass, 25ed21e
   ``clm_ret_xbar``, small build, "10,161", 24.0 / 125.2, 63.7 / 27.9, "0, 0", pass, ca82d8b
   ``clm_pull_net``, small build, "15,472", 829.6 / 1057.4, 79.5 / 20.0, "0, 0", pass, 1a0fbeb
   ``clm_extent_map``, large build, "4,155", 497.6 / 833.7, 85.4 / 26.7, "0, 0", pass, 25ed21e
   ``clm_tracker``, ``NUM_HOSTS`` 16, "30,249", 48.9 / 618.3, 60.7 / 23.5, "0, 0", pass, 25ed21e
   ``clm_mem_port_wr``, ``DEV_AW`` 42, "15,785", 359.5 / 810.0, 63.4 / 26.6, "0, 0", pass, 25ed21e
   ``clm_mem_port_ret``, ``NUM_HOSTS`` 16, "11,910", 56.5 / 87.7, 69.4 / 17.7, "0, 0", pass, aadb16c
   ``clm_host_rd``, large build, "36,508", 43.5 / 620.4, 79.5 / 17.8, "0, 0", pass, 25ed21e
   ``clm_host_wr``, ``NUM_PORTS`` 8, "39,364", 275.5 / 778.8, 59.9 / 12.3, "0, 0", pass, 25ed21e
   ``clm_host_order``, large build, "6,105", 239.4 / 713.5, 95.4 / 23.4, "0, 0", pass, 1cb27e2
   ``clm_host_req``, large build, "10,497", 30.9 / 639.1, 53.2 / 25.3, "0, 0", pass, 00c0b44
   ``clm_host_decode``, ``FMAP_ENTRIES`` 2048, "8,409", 39.8 / 672.3, 63.2 / 21.8, "0, 0", pass, 1cb27e2
   ``clm_host_lists``, "``NUM_PORTS`` 2, ``DEV_AW`` 42", "27,222", 25.0 / 622.2, 38.4 / 13.4, "0, 0", pass, cb933f9

The return path was laid out under an earlier split of the read line, 10% in
the memory port and 10% in the crossbar, and its figures are those of ``make
pnr-retime-clm_mem_port_ret`` under the current split (commit 4ccf031).

The request lists come to 79,765 cells with eight memory ports, past what one
flow run holds on the build machine, so they are laid out with two, each
port's lists at full size.

Limitations
-----------

* The fakeram7 and fakeregfile macros have one timing model, which is used at
  both corners.
* The fast-corner library of the XOR, XNOR and half-adder cells does not match
  the slow-corner library arc for arc, and the flow warns STA-1111 for those
  arcs. How they are timed at the fast corner has not been checked.
* The clock arrival at one register stands for that of every neighbor
  register, so the port timing is off by the skew between that register and
  the unit's other registers. After clock tree synthesis in earlier layouts
  the reference was within 8 ps of the median sink in five units and 32 ps
  (``clm_mem_port_ret``, late) and 34 ps (``clm_extent_map``, early, a macro
  clock pin) off it in two. It was not measured again in the current layouts.
* Each unit is timed alone, so the wiring between units is covered only by
  the port budget, and the top level needs its own run once every unit meets
  it.
