Colima-PMC synthesis and timing
===============================

Both builds are synthesized with Yosys (read through slang) on the ASAP7
standard cells of the OpenROAD flow scripts and timed with OpenSTA at 320 MHz
(a 3,125 ps clock) in the slow corner. ``make synth`` runs both builds,
``make synth-small`` and ``make synth-large`` one each, and ``make synth-unit
UNIT=<module>`` one module at its default parameters. The runs need
``FLOW_HOME`` and are not part of CI. Every figure below was measured by the
target named with it.

Flow
----

The flow configuration (``syn/config.mk``) and the constraints
(``syn/constraint.sdc``) are shared with the layout flow. Synthesis uses the
flow's own Yosys script with the slang front end. ABC maps each unit against
the clock period, and the adder map of the flow is left out. The units and
their blocks keep their hierarchy (``syn/keep.tcl``), so cell counts and path
names stay per unit. ABC therefore does not optimize across a unit boundary,
and every instance of a unit is mapped on its own.

Timing is run by ``syn/sta.tcl`` in OpenSTA on the Yosys netlist, with the
slow-corner libraries only and ideal clocks. The script stops with an error
when ``check_setup`` finds an unclocked register, an unconstrained endpoint
or a combinational loop, and when the worst setup slack is negative.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Clock
     - ``i_clk``, 3,125 ps, ideal
   * - Input and output delay
     - 1,875 ps on every data port (60% of the period), 0 ps minimum on
       inputs and -50 ps on outputs
   * - Input to output
     - 5,000 ps maximum delay, port delays included
   * - Libraries
     - ASAP7 RVT cells, slow corner (SS), with the fakeram7 and fakeregfile
       macros
   * - Reset
     - ``i_rst_n`` is a false path
   * - Hold
     - not checked before clock tree synthesis

The port delays are those of the layout flow, which gives a path between two
units 40% of the period in each unit and 20% in the wire between them. Yosys
does not read them, so they change the timing figures but not the netlist.

The reset is a false path because it has no buffer tree before placement, and
its fanout of every control register would otherwise give a figure that says
nothing about the logic.

RAMs
----

In synthesis, ``syn/clm_ram_1p.sv`` and ``syn/clm_ram_1r1w.sv`` take the place
of the behavioral wrappers in ``rtl/``. They build each array from the
platform's macros, in columns for a wide word and in rows for a deep one. A
deep array registers the row of the last read to steer its output, so the
output holds between reads as the behavioral wrapper's does.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Depth
     - Macro
   * - ``clm_ram_1p``
     - 2,048 or more
     - ``fakeram7_2048x39``
   * - ``clm_ram_1p``
     - 256 to 2,047
     - ``fakeram7_256x32``, ``fakeram7_256x34`` or ``fakeram7_256x256``
   * - ``clm_ram_1p``
     - 128 to 255
     - ``fakeram7_128x64``
   * - ``clm_ram_1p``
     - up to 127
     - ``fakeram7_64x21``, ``fakeram7_64x25``, ``fakeram7_64x28`` or
       ``fakeram7_64x256``
   * - ``clm_ram_1r1w``
     - up to 32
     - ``fakeregfile_32x46``
   * - ``clm_ram_1r1w``
     - 33 to 64
     - ``fakeregfile_64x64``
   * - ``clm_ram_1r1w``
     - 65 or more
     - ``fakeregfile_128x64``

The register-file macros have a bit mask, which is held at all ones because
every write is a whole word.

Large build unit by unit
------------------------

The large build is not synthesized in one Yosys run. Every instance of a unit
is mapped on its own, so such a run would map sixteen host ports, each larger
than those of the small build, whose whole run already takes close to an hour,
and it would hold them all in memory at once. ``make synth-large`` therefore
synthesizes every top-level unit alone at full size (``make
synth-large-<unit>``) and then the top level with those units as black boxes.
OpenSTA links one netlist of each unit into every instance of it. The host
port, of which there are sixteen, takes part through a timing model of its own
netlist (written by ``write_timing_model``). Its own run times the paths
inside it, and every other path, including those that cross a unit boundary,
is timed in the top-level run.

The small build is synthesized whole by ``make synth-small``.

Results
-------

The figures below were measured on the RTL of commit 67f298a, before the host
port took AR and AW into input registers. The runs have not been repeated on
later commits.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Flops
     - Macros
     - Cell area (um2)
     - Worst setup slack (ps)
     - Failing endpoints
   * - small (``make synth-small``)
     - 655,482
     - 89,130
     - 111
     - 85,792
     - 45.9
     - 0
   * - large (``make synth-large``)
     - not yet measured
     - not yet measured
     - not yet measured
     - not yet measured
     - not yet measured
     - not yet measured

The cell area leaves out the macros. The macros of the small build are one
``fakeram7_2048x39``, eight ``fakeram7_256x32``, 16 ``fakeregfile_128x64`` and
86 ``fakeregfile_64x64``. Per unit, the small build
(``make synth-small``) gives:

.. list-table::
   :header-rows: 1

   * - Unit
     - Copies
     - Cells
     - Flops
     - Macros
     - Cell area (um2)
   * - ``clm_host_port``
     - 4
     - 447,478
     - 61,988
     - 84
     - 58,991
   * - ``clm_mem_port``
     - 2
     - 141,147
     - 17,268
     - 16
     - 17,809
   * - ``clm_mgmt``
     - 1
     - 41,000
     - 7,543
     - 2
     - 5,829
   * - ``clm_pull_net``
     - 1
     - 9,637
     - 1,172
     - 0
     - 1,268
   * - ``clm_qos``
     - 1
     - 6,973
     - 524
     - 0
     - 888
   * - ``clm_ret_xbar``
     - 1
     - 4,904
     - 24
     - 0
     - 432
   * - ``clm_maint``
     - 1
     - 3,747
     - 582
     - 0
     - 510
   * - ``clm_extent_map``
     - 1
     - 580
     - 29
     - 9
     - 62
   * - ``clm_pmc`` (own cells)
     - 1
     - 16
     - 0
     - 0
     - 2

The large build's host port, synthesized alone at full size by ``make
synth-large-clm_host_port``, has 173,135 cells, 16,660 flops, 21 macros and
21,000 um2 of cell area, and its worst path inside the unit (from
``u_wr/acked_r`` to ``u_wr/u_order/next_r``) has 1,448.4 ps of slack. Its
ports are timed with the top level.

.. list-table::
   :header-rows: 1

   * - Block of ``clm_host_port``, large build
     - Cells
     - Flops
     - Macros
     - Cell area (um2)
   * - ``u_lists``
     - 80,998
     - 4,497
     - 2
     - 9,005
   * - ``u_wr``
     - 40,153
     - 5,844
     - 9
     - 5,345
   * - ``u_rd``
     - 32,928
     - 4,922
     - 8
     - 4,384
   * - ``u_decode``
     - 8,756
     - 314
     - 0
     - 997
   * - ``u_req``
     - 8,050
     - 913
     - 0
     - 1,008
   * - ``clm_host_port`` (own cells)
     - 2,250
     - 170
     - 2
     - 260

A run of ``make synth-small`` takes about 56 minutes in Yosys (2.0 GB peak),
of which ABC takes 47, and about 10 minutes in OpenSTA (2.7 GB), most of them
spent listing the register groups, on a machine shared with other jobs. ABC
maps every instance of a unit again, so the four host ports take most of that
time.

Worst paths
-----------

In the small build (``make synth-small``) the worst path runs from the AW
size input of a host port (``i_h_awsize``) to the host port's write burst
queue (``g_host[*].u_host_port/u_wr/u_bursts``), with 45.9 ps of slack, most of
the cycle being taken by the 1,875 ps input delay. The worst path between two
registers starts at the zero-fill queue head of the maintenance engine
(``u_maint/head_r``), passes the port arbiter's grant
(``u_qos/g_port[*].u_port_arb``) and the tracker's
allocation and hazard check, and ends at the tracker's issue flags
(``g_port[*].u_mem_port/u_tracker/issued_r``), with 856.0 ps of slack. The
next groups end at the same tracker registers and at the memory port's AR
registers, starting at the host port's queue heads
(``g_host[*].u_host_port/u_lists/o_head``), at the QoS configuration and at the
arbiter's charge register, with 862 to 982 ps of slack.

No path fails in the small build, so no RTL was changed for timing and the
latency table of the interface specification is unchanged.

Reports
-------

Each run writes its reports under ``<build folder>/syn/<build>/reports``.

.. list-table::
   :header-rows: 1

   * - Report
     - Contents
   * - ``synth_units.txt``
     - cells, flops, macros and cell area per unit
   * - ``synth_paths.txt``
     - the worst path of each of the 20 worst endpoints
   * - ``synth_groups.txt``
     - endpoints within 1,000 ps of failing, ranked by register pair
   * - ``synth_group_paths.txt``
     - one full path of each of the first 30 register pairs
   * - ``synth_setup.txt``
     - the findings of ``check_setup``, empty when clean
   * - ``synth_slack.txt``
     - worst slack, failing endpoints and the run's status

Gate-level checks
-----------------

``make gates`` simulates the netlist of the small build, so it needs a run of
``make synth-small`` in the same build folder first. It is not part of CI. The
platform's Verilog files for the fakeram7 and fakeregfile macros cannot stand
in for them: the fakeram7 ``.v`` files OR the written data into the word, and
two of the register files have one-port pins. ``syn/clm_macro_models.sv``
therefore models the macros. A one-port macro reads one cycle after the address
and holds its output between reads. A register file returns the old word when
it reads the word being written. An unknown enable or address makes the array
and the read unknown.

Three checks run, and the target fails when any of them fails:

#. Reset from an unknown state (``syn/clm_gates_reset_tb.sv``, in Icarus, with
   the platform's RVT cell models, in which every flop and macro word starts at
   X). Reset is held for 8 cycles with every VALID input and ``i_psel`` low and
   every payload input unknown. Every VALID, READY, PREADY, PSLVERR and IRQ
   output must be 0 or 1 in each of the 64 cycles after reset, beginning with
   the first.
#. Cell functions. ``syn/cell_models.py`` reads the function section of the
   platform's Verilog model of every cell that the netlist instantiates and
   writes a two-state model of each, together with an Icarus testbench. The
   testbench drives every input combination into each combinational cell, and
   64 random clock cycles into each flip-flop, and compares the model with the
   platform's model.
#. The top-level ``smoke`` test on the netlist, unchanged and with its checks
   (``syn/clm_pmc_gates.sv`` gives the netlist the parameters of ``clm_pmc``).
   The testbench is class based, so this check is compiled by Verilator, which
   gives every flop a random value instead of X.

For the smoke test, ``syn/cell_models.py`` also writes a copy of the netlist in
which every cell instance is replaced by the function of check 2 on the
instance's own nets, and every flip-flop by a register clocked by its ``CLK``
net. The nets, the macros and the module hierarchy are those of the netlist.
The cell instances themselves are not given to Verilator. To decide whether to
inline a module, it walks the module's list of instances once for each
instance, so its time grows with the square of the number of instances of one
cell (the small build has about 110,000 ``AO21x1`` and 90,000 ``DFFHQx4``
instances). Builds with the cell modules were stopped in that step after 8 and
11 minutes, and an earlier build with the platform's cell models had not
finished after 40 minutes. The timing checks, notifiers and X rows of the
flip-flop table are left out, because Verilator is two-state. The target does
not compare the expanded copy with the netlist itself, so a fault in the
expansion would show only as a failure of the smoke test.

The generated C++ comes to about 320 MB, so it is compiled at ``-O0`` in 32
groups with four jobs. Verilator exits before the compiler starts, because it
holds about 5 GB until it exits. The memory of the Icarus runs is not measured
by the target.

The figures below are from ``make gates`` on a netlist of 666,267 cells, on
eight shared cores. The whole target took 23 minutes.

.. list-table:: ``make gates`` on the small build
   :header-rows: 1

   * - Check
     - Result
     - Time
     - Largest process
   * - Reset from X
     - pass
     - 245 s
     - not measured
   * - Cell functions
     - pass (71 cells)
     - 25 s
     - not measured
   * - Smoke, Verilator
     -
     - 649 s
     - 5.2 GB
   * - Smoke, C++ compile
     -
     - 448 s
     - 0.8 GB
   * - Smoke, run
     - pass (2,576 cycles)
     - 25 s
     - 41 MB

A copy of the reset testbench with no reset cycles fails in every cycle (the
host port READY and VALID outputs, the memory port VALID outputs and IRQ are
X), which shows that it detects unknown outputs. A copy of a generated model
with one gate changed fails the cell check.
