Colima-PMC synthesis and timing
===============================

Both builds are synthesized with Yosys (read through slang) on the ASAP7
standard cells of the OpenROAD flow scripts and timed with OpenSTA at 320 MHz
(a 3,125 ps clock) in the slow corner. ``make synth`` runs both builds,
``make synth-small`` and ``make synth-large`` one each, and ``make synth-unit
UNIT=<module>`` one module at its default parameters, which are the large
build's. The runs need ``FLOW_HOME`` and are not part of CI. Every figure below
names the target that measured it.

Flow
----

Synthesis uses the flow's own Yosys script with the slang front end and the
configuration of the layout flow (``syn/config.mk``). ABC maps each unit
against the clock period, and the flow's adder map is left out. The units and
their blocks keep their hierarchy (``syn/keep.tcl``), so cell counts and path
names stay per unit. ABC therefore maps every instance of a unit on its own
and does not optimize across a unit boundary.

Timing is run by ``syn/sta.tcl`` in OpenSTA on the Yosys netlist, with the
slow-corner (SS) libraries of the RVT cells and the macros, ideal clocks and
the constraints of the layout flow (``syn/constraint.sdc``, see Colima-PMC
layout, Constraints). Hold is not checked. The reset ``i_rst_n`` is a false
path, because it has no buffer tree before placement and its fanout to every
control register would give a figure that says nothing about the logic. The
script fails when ``check_setup`` finds an unclocked register, an
unconstrained endpoint or a combinational loop, or when the worst setup slack
is negative. The check runs before the reset is set false, so a register
loaded from the reset alone (the APB ready) counts as constrained. Yosys does not read the constraints, so they change the timing
figures but not the netlist.

The port delays count from the clock pin of one register, which has no latency
under an ideal clock. The figures below were measured with the delays set on
the clock itself, before commit 0de7e0e, which gives the same delays under an
ideal clock.

RAMs
----

In synthesis, ``syn/clm_ram_1p.sv`` and ``syn/clm_ram_1r1w.sv`` take the place
of the behavioral wrappers in ``rtl/``. They build each array from the
platform's macros, in columns for a wide word and in rows for a deep one. A
deep array registers the row of the last read to steer its output, so the
output holds between reads as the behavioral wrapper's does. The register-file
macros have a bit mask, which is held at all ones because every write is a
whole word.

=================  ==============  ==================================================================
Wrapper            Depth           Macro
=================  ==============  ==================================================================
``clm_ram_1p``     2,048 or more   ``fakeram7_2048x39``
``clm_ram_1p``     256 to 2,047    ``fakeram7_256x32``, ``fakeram7_256x34`` or ``fakeram7_256x256``
``clm_ram_1p``     128 to 255      ``fakeram7_128x64``
``clm_ram_1p``     up to 127       ``fakeram7_64x21``, ``fakeram7_64x25``, ``fakeram7_64x28`` or
                                   ``fakeram7_64x256``
``clm_ram_1r1w``   up to 32        ``fakeregfile_32x46``
``clm_ram_1r1w``   33 to 64        ``fakeregfile_64x64``
``clm_ram_1r1w``   65 or more      ``fakeregfile_128x64``
=================  ==============  ==================================================================

Large build unit by unit
------------------------

Because every instance of a unit is mapped on its own, one Yosys run of the
large build would map sixteen host ports, each larger than those of the small
build, and hold them all in memory at once. ``make synth-large`` therefore
synthesizes every top-level unit alone at full size (``make
synth-large-<unit>``) and then the top level with those units as black boxes.
OpenSTA links one netlist of each unit into every instance of it. The host
port takes part through a timing model of its own netlist (written by
``write_timing_model``). Its own run times the paths inside it, and the
top-level run times every other path, including those that cross a unit
boundary. The small build is synthesized whole by ``make synth-small``.

Results
-------

Both builds meet 320 MHz at the slow corner, with no failing endpoint. Slack is
in ps, and the cell area leaves out the macros.

=========  ======================  =======  =========  =======  ======  =========  ============  ====================
Build      Target                  Commit   Cells      Flops    Macros  Cell area  Worst setup   Register to register
                                                                        (um2)      slack         slack
=========  ======================  =======  =========  =======  ======  =========  ============  ====================
small      ``make synth-small``    1d948d1  677,972    94,924   111     89,729     282.6         825.2
large      ``make synth-large``    9472c2b  3,902,955  382,575  426     478,339    235.9         608.5
=========  ======================  =======  =========  =======  ======  =========  ============  ====================

The small build's macros are one ``fakeram7_2048x39``, eight
``fakeram7_256x32``, 16 ``fakeregfile_128x64`` and 86 ``fakeregfile_64x64``.
The large build's register-to-register slack is of commit 972ff86, because
the run of commit 9472c2b was stopped after it had printed its worst slack.
The large build has not been synthesized whole since commit 9472c2b. Per unit,
with the small build at commit 1d948d1 and the large build at commit 972ff86:

===========================  ============  ===========  ===========  ============  ===========  ===========
Unit                         Small copies  Small cells  Small flops  Large copies  Large cells  Large flops
===========================  ============  ===========  ===========  ============  ===========  ===========
``clm_host_port``            4             461,307      66,916       16            2,780,640    274,576
``clm_mem_port``             2             140,884      17,584       8             613,176      72,816
``clm_ret_xbar``             1             5,016        46           1             134,370      320
``clm_qos``                  1             11,195       820          1             149,133      7,912
``clm_pull_net``             1             11,922       1,210        1             110,602      4,784
``clm_mgmt``                 1             42,656       7,576        1             105,854      20,392
``clm_maint``                1             4,225        668          1             10,903       1,668
``clm_extent_map``           1             751          104          1             1,399        107
``clm_pmc`` (own cells)      1             16           0            1             200          0
===========================  ============  ===========  ===========  ============  ===========  ===========

The large build's host port (``make synth-large-clm_host_port``, commit
9472c2b) has 173,790 cells, 17,161 flops, 21 macros and 21,409 um2 of cell
area. Its worst path inside the unit runs from the request stage's write input
register (``u_req/u_write_in``) to the decode's interleave ways
(``u_decode/stage2_ways_log_r``), with 1,193.0 ps of slack. Its ports are
timed with the top level.

==========================================  =======  =====  ======  ===============
Block of ``clm_host_port``, large build     Cells    Flops  Macros  Cell area (um2)
==========================================  =======  =====  ======  ===============
``u_lists``                                 82,627   4,497  2       9,223
``u_wr``                                    38,347   5,908  9       5,241
``u_rd``                                    32,533   5,130  8       4,492
``u_req``                                   9,582    1,209  0       1,229
``u_decode``                                8,534    241    0       971
``clm_host_port`` (own cells)               2,167    176    2       253
==========================================  =======  =====  ======  ===============

``make synth-small`` took 27 minutes (3.2 GB peak) on a machine shared with
layout runs. ABC maps every instance of a unit again, so
the four host ports take most of that time. In ``make synth-large`` Yosys
took 28 minutes on the host port, 24 on QoS, 7 on management and 6 on the
memory port.

Worst paths
-----------

These runs time the whole design, so a path that crosses a unit boundary is
timed in full. In the small build the worst path runs from a host's RREADY
input (``i_h_rready``) into the read side's ID order
(``g_host[*].u_host_port/u_rd/u_order/o_head``), most of it in the 1,875 ps
input delay. In the large build it runs from a host's RREADY input
(``i_h_rready``) to the host port's timing model. In both builds the worst
path between registers starts at the maintenance engine's zero-fill queue head
(``u_maint/head_r``) and passes the port arbiter's grant and the tracker's
allocation and hazard check to the tracker's issue flags
(``g_port[*].u_mem_port/u_tracker/issued_r``).

Unit port budgets
-----------------

The layout gives each unit 1,250 ps of a path that crosses a unit boundary.
``make synth-unit UNIT=<module>`` synthesizes one module alone at the large
build's parameters and times it against that budget. The units below are
those whose budget shapes their RTL. Slack is the worst at the slow corner, in
ps. The host port's read and write paths and the request lists were
synthesized with the parameters of their layout (``SYNTH_PARAMS``).

====================  ======  ====================================================  =======
Unit                  Slack   Worst path                                            Commit
====================  ======  ====================================================  =======
``clm_qos``           180.4   ``i_qos`` to ``g_port[6].u_port_arb/fit_r``           eb3c8db
``clm_mem_port``      208.1   ``i_alloc`` to ``u_tracker/issued_r``                 7f3ea14
``clm_extent_map``    903.2   not recorded                                          d7f50c2
``clm_host_port``     -114.1  ``i_ret`` to ``u_rd/u_order/next_r``                  e17a26a
``clm_host_rd``       225.0   ``i_ret`` to ``serve_addr_r``                         e771cd4
``clm_host_wr``       528.9   ``i_wack_valid`` to ``acked_r``                       e771cd4
``clm_host_lists``    292.4   ``i_done_tag`` to ``queued_less_r``                   ae218d3
====================  ======  ====================================================  =======

The RTL keeps these paths short in the following ways.

* QoS registers its settings on entry and keeps the deficit signs in
  registers. Each port arbiter ranks its hosts from registers alone (hosts
  that can work in the current round, then those that the next refill makes
  positive, then the rest, each class in round-robin order), so one search
  over the hosts with work gives the pick that the round's three candidate
  sets gave in turn. The admissions, the allocation valid and the zero-fill
  grant are formed host by host from the data select and each host's fit,
  so no output waits for the start decision. The arbiter also prepares its
  quota fit a cycle ahead (``fit_r``), a table per host of whether
  a head of one to five lines fits the quota in the next cycle, for each value
  of the next occupancy's two low bits, built from this cycle's occupancy and
  the host's own admitted line. A port's tracker frees at most two entries a
  cycle, so the grant only looks the entry up. At commit eb3c8db ``make
  synth-unit UNIT=clm_qos`` gives +180.4 ps at WC with 142,457 cells. Its
  worst path (20 cells) runs from a quota setting through the quota limits to
  the fit table, not through a grant. With ``SYNTH_PARAMS='NUM_PORTS 2'``, the
  size that is laid out, it gives +222.9 ps with 41,552 cells, the worst path
  running from ``cur_offset_r`` to ``o_alloc``. ``make synth-unit
  UNIT=clm_port_arb`` gives +306.7 ps with 15,640 cells at commit bc21b1e,
  whose fence-boost pick is a ``clm_rr_arb``. The ranked pick written out
  inline gave +272.1 ps with 16,285 cells (commit 07bbe1d).
* In the memory port the return grant only selects between tracker counts
  prepared from the heads of the return lists, so a read's tracker entry can
  still be freed in its grant cycle. Freeing it a cycle later holds every
  read's entry a cycle longer, and the large build's ``release_load`` then
  keeps 77.9% of a host's bandwidth against the 80% target. The return lists
  keep each head's successor and the fields of each head line in registers,
  so the grant selects among registers and reads the link array only for the
  line after the successor. ``make synth-unit UNIT=clm_mem_port_ret
  SYNTH_PARAMS='NUM_HOSTS 16'`` (commit 40c8bed) gives 8,571 cells, and its
  worst path from the grant reaches ``head_next_r`` in 765.7 ps, where the
  lists without these registers needed 1,163.8 ps to ``head_r``. The
  crossbar also sends each grant one-hot, and the lists select the head with
  those bits, because the binary host fanned out to the whole multiplexer and
  its path to ``o_free_idx`` took 634.8 ps of the 625 ps it is given (-9.8 ps,
  commit 4282914). At commit 149c6fc the same run gives +94.5 ps with 8,947
  cells, and the worst path from the grant, from ``i_ret_gnt_onehot`` to
  ``o_free_idx``, takes 517.3 ps.
* The return crossbar matches a cycle ahead, on the lines that the ports will
  hold when its grant reaches them, and sends the grant from registers. Its
  worst path at the large build runs from ``i_fill_host`` to ``host_mask_r``
  with 117.6 ps of slack (``make synth-unit UNIT=clm_ret_xbar``, commit
  40c8bed, 135,654 cells).
* The extent map registers its update and ownership read data, which
  management reads a cycle later.
* The host port registers the channel interleave on entry. Its read path keeps
  the bypass terms per tag in registers, masks the ID-order link late with the
  release, and reads the burst shape for the returned tag and for the pick side
  by side. Both paths register their slot releases, so a freed slot reaches the
  request stage a cycle later, and the read path's output data is one gate
  behind the reorder buffer, selected by eight registered copies of the output
  select, one for each 64 lanes.
* The request lists register QoS's admissions as they arrive and update their
  front registers and counts from the registered admission a cycle later. The
  head and the queued lines are selected between registers by a registered
  copy of the admission that serves the outputs alone. A new piece that finds
  the front full waits in a fourth front register, which counts as the first
  piece of the list unless the head's last line was admitted in that cycle.
  The host port's fence counts and the zero-fill walkers take the admissions
  and the zero-fill grant in the same way.

The host port is timed whole in ``make synth-large``, its inside on its own
netlist and its ports through its timing model at the top level (commit
972ff86, figures under Results).

Reports
-------

Each run writes its reports under ``<build folder>/syn/<build>/reports``.

===========================  ===============================================================
Report                       Contents
===========================  ===============================================================
``synth_units.txt``          cells, flops, macros and cell area per unit
``synth_paths.txt``          the worst path of each of the 20 worst endpoints
``synth_reg_paths.txt``      the same between registers
``synth_setup.txt``          the findings of ``check_setup``, empty when clean
``synth_slack.txt``          worst slack, failing endpoints and the run's status
===========================  ===============================================================

Gate-level checks
-----------------

``make gates`` checks the netlist of the small build, so it needs a run of
``make synth-small`` in the same build folder first. It is not part of CI. The
platform's Verilog files for the fakeram7 and fakeregfile macros cannot stand
in for them: the fakeram7 ``.v`` files OR the written data into the word, and
two of the register files have one-port pins. ``syn/clm_macro_models.sv``
therefore models the macros. A one-port macro reads one cycle after the address
and holds its output between reads. A register file returns the old word when
it reads the word being written. An unknown enable or address makes the array
and the read unknown.

Four checks run. The target fails when any of them fails, when a tool, the
netlist, a cell model or a liberty file is missing, and when a log lacks the
line that reports its result.

#. Reset from an unknown state (``syn/clm_gates_reset_tb.sv``, in Icarus, on
   the netlist as written with the platform's RVT cell models and
   ``empty.v``, in which every flop and macro word starts at X). Reset is held
   for 8 cycles with every VALID input and ``i_psel`` low and every payload
   input unknown. Every VALID, READY, PREADY, PSLVERR and IRQ output must be 0
   or 1 in each of the 64 cycles after reset, beginning with the first.
#. Cell functions. ``syn/cell_models.py`` reads the function section of the
   platform's Verilog model of every cell that the netlist instantiates and
   writes a two-state model of each, together with an Icarus testbench. The
   testbench drives every input combination into each combinational cell, and
   64 random clock cycles into each flip-flop, and compares the model with the
   platform's model.
#. Equivalence of the expanded copy. ``syn/cell_models.py`` also writes a copy
   of the netlist in which every cell instance is replaced by the function of
   check 2 on the instance's own nets, and every flip-flop by a register
   clocked by its ``CLK`` net. The nets, the macros and the module hierarchy
   are those of the netlist. Yosys writes every module of the netlist and of the
   copy as an AIGER file. On the netlist side the cells take their functions
   from the platform's liberty files, and on both sides the macros and the
   instances of other modules become ports. ABC's ``dsec`` must find each pair
   equivalent (``cec`` for the three modules without flops). Both sides start
   with every flop at 0, because ``dsec`` compares two designs from one
   initial state.
#. The top-level ``smoke`` test on the expanded copy, unchanged and with its
   checks (``syn/clm_pmc_gates.sv`` gives the netlist the parameters of
   ``clm_pmc``). The testbench is class based, so this check is compiled by
   Verilator, which gives every flop a random value instead of X.

The smoke test runs on the expanded copy, not on the netlist with the
platform's cell models. Icarus 13 cannot compile the testbench (it stops on
unpacked structures, ``inside`` and the class code), and Verilator's time on
netlists with the platform's cell models grows with the square of the cell
count or faster. On the netlist of ``make synth-unit UNIT=clm_maint`` (10,903
cells) and on four renamed copies of it under one top level (43,612 cells),
Verilator took 16 s and 85 s with the cells inlined, and 21 s and 138 s with a
configuration-file ``no_inline`` for the cell modules. The inline step grew
from 0.6 s to 15.5 s in the first case, and the scope and link steps from 1.2 s
and 1.6 s to 30.5 s and 35.9 s in the second. These runs were made by hand with
``verilator --cc --stats``, without the C++ compile. At the square of the cell
count the inline step alone would take about an hour on the 677,972 cells of
the small build, so the netlist as written was not given to Verilator.

The generated C++ of the expanded copy comes to about 320 MB, so it is
compiled at ``-O0`` in 32 groups with four jobs. Verilator exits before the
compiler starts, because it holds about 5 GB until it exits. Each module's
equivalence runs in its own Yosys process, four at a time, which keeps each
process small (0.46 GB for the largest module, measured by hand). The memory
of the Icarus and Yosys runs is not measured by the target.

The figures below are from ``make gates`` on the netlist of commit 1d948d1
(677,972 cells in 54 modules), on eight cores shared with layout runs. Every
check passed, and the smoke test ran 2,589 cycles. The largest process of the
target, measured around it, held 6.8 GB.

.. list-table:: ``make gates`` on the small build
   :header-rows: 1

   * - Check
     - Result
     - Time
     - Largest process
   * - Reset from X
     - pass
     - 126 s
     - not measured
   * - Cell functions
     - pass (76 cells)
     - 11 s
     - not measured
   * - Equivalence
     - pass (54 of 54 modules)
     - 271 s
     - not measured
   * - Smoke, Verilator
     - pass
     - 529 s to Verilate, 144 s to compile, 9 s to run
     - 5.3 GB (Verilator)

A copy of the reset testbench with no reset cycles fails in every cycle (the
host port READY and VALID outputs, the memory port VALID outputs and IRQ are
X), which shows that it detects unknown outputs. A copy of a generated model
with one gate changed fails the cell check. The equivalence commands of the
target, run by hand on the netlist of ``make synth-unit UNIT=clm_maint``, find
a copy of its expanded netlist with one gate changed at an output not
equivalent.

The smoke test fails on a copy of the small build's netlist in which one cell
driving bit 7 of host 0's ``o_h_rdata`` is changed from ``AO21x1`` to
``OA21x2`` (a deliberate test bug, not in the repository). The copy was
expanded and built with the commands of ``make gates``, run by hand: Verilator
took 674 s and 5.2 GB, the C++ compile 331 s with two jobs, and the run 22 s,
failing at cycle 2,344 with a read response that matches no allowed outcome.
