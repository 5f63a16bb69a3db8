Colima-PMC formal verification
==============================

The units whose faults simulation misses most easily are proved with
SymbiYosys: the tracker (per-line ordering, entries and counts), the host
port's ID chains (response order), the FIFO, the return crossbar and the
round-robin arbiter (exclusive grants, routing and progress), the extent map
(epoch flip and lookups at the flip), the port arbiter (tracker and quota
limits) and the maintenance engine (the release fence, zero-fill completion
and the lines written by a zero-fill pass). ``make formal`` runs every proof
in ``formal/`` through ``formal/run.sh`` and fails on any result other than a
pass, including a time-out or an undecided induction. ``make formal-deep``
runs the longer jobs in ``formal/deep/`` the same way, outside CI. Each
figure below names the target that measured it.

Property wrappers
-----------------

Each unit is proved through a wrapper ``formal/clm_<unit>_props.sv`` that
instantiates the unchanged RTL. The wrapper holds a reference model of what the
unit must do, built from the interface specification and the unit contract,
never from the RTL's own state. What the unit's neighbors guarantee is
written as assumptions (for example, the memory port completes only accesses
that are outstanding, and a host holds a partly admitted head). Reset may be
asserted again in any later cycle. Every proof starts in reset.

Properties that range over many items are checked for one watched item chosen
by the solver: a tracker line and one allocation on it, a host tag and its ID,
a forward map entry and an ownership entry, a crossbar port and host, a
release accepted by the maintenance engine. The watched inputs may change only
while reset is asserted, and a marked allocation or release is picked in the
cycle it is accepted, so every choice is covered.

Every property is written twice. The form for SymbiYosys is a clocked
``assert property`` of one expression, with helper registers for anything
that spans cycles. The concurrent form (with ``|->``, ``|=>``, ``##[1:N]`` and
``disable iff``) is compiled by Verilator and run by a unit testbench
``dv/unit/clm_<unit>_props_tb.sv`` with random stimulus that meets the
assumptions. Verilator checks the assumptions there as assertions, so the
testbench cannot drive an illegal case unnoticed.

Induction needs the unit's internal state tied to the model. Lemmas do this
through hierarchical references into the unit (for example, the tracker's
valid, wait and predecessor fields, the round-robin pointers of its pickers,
and the maintenance engine's queue and walker counts). Lemmas are proved like
every other property. Where a lemma compares every pair or triple of entries,
it is built for at most 16 entries or tags in use.

Instance sizes
--------------

``clm_tracker`` and ``clm_host_order`` take their number of entries as the
parameter ``ENTRIES``, which defaults to ``TRK_ENTRIES`` (64) and ``TAGS``
(64). Every instance in the RTL keeps the default. The proofs run the same
RTL in three ways:

* A small instance with every entry usable (4 tracker entries, 8 host-order
  tags) is proved by induction. This is the full-induction proof of the
  ordering, entry and count properties. ``make formal-deep`` also proves the
  tracker by induction at 6 entries, all usable.
* The shipped size with allocation held to a window by an assumption on the
  environment (the tracker allocates only into its lowest four entries, the
  host port uses only its lowest six tags) is proved by induction. This checks
  the index and count widths, the lowest-free pick and the 64-wide pickers at
  their shipped size.
* The shipped size with every entry usable is run bounded, because the
  lemmas over all pairs and triples of 64 entries are too large to build.
  ``make formal`` bounds the tracker at depth 8, and ``make formal-deep`` at
  depth 12.

The small instance stands for the shipped one because every entry has the
same logic, built by the same loops at every size, and entries interact only
through the line compare, the predecessor index, the lowest-free pick, the
round-robin pickers and the counts. A fault that needs more entries in use
than the small instance has (a line chain longer than 6 tracker entries, or
longer than 4 in ``make formal``, more than 8 tags of one ID) is not covered by
induction. It is covered only by the bounded run and by simulation. This is an
argument, not a proved reduction.

At 6 entries the completion indices are 3 bits wide and can name two entries
that do not exist. A bit select past the last entry is undefined in the
solver, so the completion assumptions alone let such a completion through,
and the counts then move with no entry behind them. The wrapper therefore
assumes that a completion or free names an existing entry (``done_range``),
which is always true when ``ENTRIES`` is a power of two.

The maintenance engine is proved at the small and the large build
(``NUM_HOSTS`` and ``NUM_PORTS`` of 4 and 2, and 16 and 8), so no size
argument is needed. The extent size and the number of ports in use are free
within the specified ranges, so a zero-fill pass on a port is between 128
lines (512 at 2 ports) and 2^24 lines long. No pass ends within the base case,
and the end of a pass is covered by the induction step only.

The port arbiter's host count is the parameter ``NUM_HOSTS``. It is proved by
induction at 4 hosts and bounded at 16.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Unit
     - Property
     - Statement
   * - ``clm_tracker``
     - ``line_single``
     - At most one access per line is at memory. An access issues (by
       allocation or by take) only while no other access of its line is
       issued and not completed, and at most one access of a line issues in a
       cycle.
   * -
     - ``issue_in_order``
     - A watched allocation issues only after every older access of its line
       has completed (read data received or write response received).
   * -
     - ``alloc_free_entry``
     - An allocation never takes an entry in use.
   * -
     - ``free_count``, ``occ_count``, ``busy``
     - ``o_free``, ``o_occ`` and ``o_busy`` equal the counts of the entries
       in use, by host and epoch, maintenance entries excluded.
   * -
     - ``payload``
     - A watched entry keeps the request it was allocated with until it is
       freed.
   * -
     - ``unblocked_offered``
     - Once every older access of its line has completed, a watched entry that
       has not issued is offered for issue in the same cycle.
   * -
     - ``take_bound``
     - From then until it issues, at most n - 1 takes of its kind (read or
       write) go to other entries, n being the number of entries that can be
       in use.
   * - ``clm_host_order``
     - ``active``
     - The active tags are exactly those allocated and not released.
   * -
     - ``watch_id_kept``
     - An active tag keeps its ID.
   * -
     - ``head_oldest``
     - A watched active tag heads its chain exactly when no older active tag
       has its ID.
   * - ``clm_fifo``
     - ``count``, ``flags``
     - The count, full and empty follow the pushes and pops.
   * -
     - ``first_out``, ``second_out``
     - Two watched words, the second pushed after the first, reach the head
       after exactly the words pushed before them have left, with their data.
   * - ``clm_ret_xbar``
     - ``host_one_port``
     - No host is granted by two ports in one cycle. A port grants at most
       one host by construction, because it names one host.
   * -
     - ``grant_requested``
     - A port grants only a host for which it holds a line when the grant
       reaches it.
   * -
     - ``same_grant``
     - Every grant equals that of a reference matching made in the cycle of
       the grant on the lines the ports hold then, with each round-robin
       pointer kept as the index of its last winner and each port naming a
       host by deficit round-robin (Return crossbar).
   * -
     - ``same_onehot``
     - Each port's one-hot grant has exactly the bit of its granted host set,
       and no bit without a grant.
   * -
     - ``route``
     - A host's output is valid exactly in the cycle after a grant to it, and
       carries the granting port's line.
   * -
     - ``round_bound``
     - The watched port goes at most ``ROUND_BOUND`` cycles without
       beginning a new round.
   * -
     - ``credit_bound``
     - A request held while its host's deficit at its port is positive
       waits at most ``CREDIT_BOUND`` cycles.
   * -
     - ``wait_bound``
     - A request held until granted waits at most
       ``(1 - d) * (ROUND_BOUND + 1) + CREDIT_BOUND`` cycles, d being its
       host's deficit at its port when the wait begins, and at most
       ``CREDIT_BOUND`` cycles if d is positive.
   * - ``clm_rr_arb``
     - ``grant``
     - The grant is one-hot, requested, and present whenever a request is.
   * -
     - ``fair``
     - A held request is granted before ``N - 1`` accepted grants have gone
       to other requesters.
   * - ``clm_extent_map``
     - ``epoch``
     - ``o_epoch`` of a host flips exactly at the end of the cycle after a
       flip write to that host is offered, the cycle in which the write
       reaches the map.
   * -
     - ``lookup_epoch``, ``lookup_entry``
     - A lookup returns the epoch in force in its issue cycle and the watched
       entry as last written, so a lookup before a flip write reaches the map
       returns the old entry and epoch and every later lookup the new ones.
   * -
     - ``lookup_ready``
     - A host's lookup is refused only before initialization and in the
       cycle after the update port is offered an update of that host.
   * -
     - ``update_read``, ``own_read``
     - Update port and ownership port reads return the watched entries as
       last written, or invalid and free after initialization.
   * -
     - ``init_bound``, ``init_stays``
     - Initialization completes within ``max(FMAP_ENTRIES, 2048)`` cycles of
       reset (the ownership banks hold 2,048 entries each) and stays complete.
   * - ``clm_port_arb``
     - ``tracker_room``, ``quota``
     - No line is admitted without a free tracker entry, and no host line
       beyond the host's quota.
   * -
     - ``adm_single``, ``adm_line``, ``adm_consecutive``
     - One line is admitted per cycle. A piece's lines are admitted in order,
       in consecutive cycles, with the head's fields, slot plus offset and
       line address plus offset, the last one flagged. No piece of a stopped
       host starts.
   * -
     - ``zero_grant``
     - A zero-fill grant allocates a maintenance write of the offered line.
   * - ``clm_maint``
     - ``fence_done``
     - A watched release completes only after a cycle, with no older release
       left, in which its host's pending count of the cycle before and the
       tracker count of every port were zero for its old epoch.
   * -
     - ``done_op``
     - Releases complete in the order accepted, and the watched one completes
       with the operation it was accepted with.
   * -
     - ``zero_after_fence``
     - While the watched release is the oldest, zero-fill lines are offered
       only if it is an owner's release and its fence has passed.
   * -
     - ``zero_acked``
     - When any release completes, every zero-fill write granted on every port
       has its completion.

Together, ``line_single`` and ``issue_in_order`` state that accesses to a line
reach memory in admission order, one at a time. Progress of a tracker entry
follows from proved steps: ``unblocked_offered`` (an entry is offered as soon
as its line is clear), ``take_bound`` (an offered entry is taken after at
most n - 1 other takes of its kind, 63 at the shipped size) and
``line_single`` with ``issue_in_order`` (the entries ahead of it on its line go
one at a time). An entry with k older accesses on its line is therefore issued
after at most k memory completions plus 64 takes per access. The composition
over the line is an argument, not one proved property.

The fence properties hold for any behavior of the busy inputs. They do not
rely on an old-epoch count staying at zero once it has reached it, which the
rest of the design ensures (no new line takes an old epoch after the flip).
The engine registers the host ports' pending counts, so ``fence_done`` reads
them a cycle late, as the engine does. A line moves from its host's count to a
tracker count in one cycle, so the late copy overlaps the tracker count. The
wrapper offers no HOST_DOWN for a host whose earlier HOST_DOWN has not yet
completed, as management ensures.

Zero-fill passes
----------------

The zero-fill proof ``formal/clm_maint_fill.sby`` checks the lines written by
each pass of the watched release. Its wrapper
``formal/clm_maint_fill_props.sv`` instantiates the maintenance wrapper and
takes the watched release and its lemmas from it, so the ``clm_maint``
properties are proved again in this job. A pass is a run of cycles in which
``o_zero_active`` is asserted. A pass run again after a failed write is a new
pass and is checked on its own. A line is written when it is offered and
granted on a port.

The model takes the extent from the interface specification (Release,
host-down and zero-fill). Every port in use writes the port-local lines
``[(dx * E) >> P, ((dx + 1) * E) >> P)``, with E the extent size in lines and
dx that of the watched release. The model computes this range on its own and
does not use the engine's line shift. The solver picks a watched port and a
line offset in the extent, which may change only while reset is asserted. The
releases handed to the engine are assumed to name a dx below ``DX_LIMIT``, as
management ensures, so the extent lies within the device.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``fill_in_pass``
     - Zero-fill lines are offered only during a pass.
   * - ``fill_range``
     - While the watched release is the oldest, every line offered is on a
       port in use and within the extent.
   * - ``fill_once``
     - While the watched release is the oldest, the watched line is offered
       only if it has not been written earlier in the same pass.
   * - ``fill_all``
     - When a pass of the watched release ends, the watched line has been
       written exactly once in it, provided the watched port is in use.
   * - ``fill_ends``
     - A pass in which no line is offered and no zero-fill write is waiting
       for its answer ends in the next cycle.

The offset is free, so ``fill_once`` and ``fill_all`` hold for every line of
the extent, and ``fill_range`` rules out every other line. A pass therefore
writes each of its ``E >> P`` lines per port once, never offers a line after
all of them have been written, and ends by ``fill_ends`` once every write has
its answer. That an offered line is granted and a granted write is answered
is the memory port's part and is not proved here. The end of a pass is shown
by these steps, not by one property with a bound in cycles.

The lemma ``lemma_fill`` ties the walkers to the model during a pass of the
watched release. On every port in use the next line is the first line of the
extent plus the lines issued, the counts lie within the extent and start at
its full size, and the count of writes of the watched line agrees with the
walker's position. Ports not in use have no line left. The lemma also holds
the watched release below ``DX_LIMIT``, because the assumption acts only in
the cycle a release is accepted.

The job is run at the small build (4 hosts, 2 ports) only. With the extent
size and the number of ports in use free, a pass is 512 to 2^24 lines long on
a port, so no pass ends within the base case. ``fill_all`` and ``fill_ends``
at the end of a pass are covered by the induction step only. In runs by hand
the induction closed at depth 3 and failed on ``lemma_marked`` at depth 2.
The job runs at depth 6. The first cycle of a pass is 6 cycles after
reset, so its base case ends before any pass starts.

Return crossbar
---------------

Each memory port of the crossbar names one of the hosts it holds lines for by
deficit round-robin, and the hosts and ports then match as before. The
reference in ``formal/clm_ret_xbar_props.sv`` keeps a 12-bit signed deficit
and a refilled flag per port and host (reset 0). A port names the first host
after its last accepted host that has a line and either a positive deficit or
no refill yet in the current round. When there is none, a new round begins,
the port names the first host with a line, every host with a line gets its
quantum (four times its weight) added and is marked refilled, and every other
host's deficit is cut to at most 0 and its mark cleared. A host without the
mark is refilled with its first accepted line of the round. Every accepted
line is charged one, saturating at -2,048, including a line that the port
takes from a host it did not name.

The crossbar registers the weights twice and makes each matching a cycle
before its grant appears, so the reference takes the quantum of a grant's
cycle from ``i_weight`` three cycles earlier, with 0 taken as 1. The three
registers reset to ``WEIGHT_RESET``.

``lemma_deficit`` ties the crossbar's ``deficit_r``, ``positive_r`` and
``refilled_r`` to the reference's state after the matching of the current
cycle, as ``lemma_ahead`` does for the masks, and the crossbar's weight and
quantum registers to the reference's weight pipeline. It also holds every deficit at
or below the largest quantum, and one below it for a host without a line,
because such a host lost its last line to a grant or was cut to 0.

The weights are assumed to be at most ``WEIGHT_LIMIT``. The small task takes
2 (quanta of 4 and 8), and the large task leaves the weights free.

A line taken from a host that the port did not name is charged as well, so a
host can fall deep into debt and then waits for its deficit to rise one
quantum per round. No fixed cycle bound of useful size holds. Progress is
therefore stated in three parts. ``round_bound`` and ``credit_bound`` bound
the length of a round and the wait of a request whose host has credit or no
refill yet. The deficit of a waiting request rises by at least one at every
new round and is not charged, so ``wait_bound`` follows, with ``lemma_wait``
as its induction step. ``ROUND_BOUND`` is 8 times the largest quantum less
one and ``CREDIT_BOUND`` is 10. These four properties are removed from both
proof tasks and run only in the testbench below. A small task with quantum 4,
``ROUND_BOUND`` 31 and depth 34 failed induction on ``round_bound`` after 3
minutes, and its counterexample, which may start from an unreachable state,
was not analysed.

Results
-------

Times are from one ``make formal`` run with four jobs in parallel, except
those of ``clm_port_arb``, which come from one run of ``formal/run.sh`` for
that proof alone under ``nice -n 10``, with the ranked arbiter of commit
eb3c8db, on the same machine while layout and test runs loaded it (load
average 20 to 25 on its 8 cores). Wall is
wall-clock seconds, and CPU is the process time that SymbiYosys reports for
the task's tools. Induction depth is the k of k-induction. A bounded result
of depth d covers every input sequence from reset, and its assertions over the
first d - 1 cycles only, because the failure of a concurrent assertion is seen
one step after its cycle. A probe assertion on a free-running counter in the
port arbiter's proof at depth 6 failed for the counter's value in cycle 4 and
not for its value in cycle 5.

.. list-table::
   :header-rows: 1

   * - Job and task
     - Sizes
     - Result
     - Wall
     - CPU
   * - ``clm_tracker entries4``
     - 4 entries, all usable, 4 hosts, any line address
     - proved, induction depth 2
     - 89 s
     - 22 s
   * - ``clm_tracker window``
     - 64 entries, at most 4 in use, 4 hosts, any line address
     - proved, induction depth 2
     - 125 s
     - 45 s
   * - ``clm_tracker full``
     - 64 entries, all usable, 4 hosts, window lemmas not built
     - bounded, depth 8
     - 178 s
     - 68 s
   * - ``clm_host_order tags8``
     - 8 tags, all usable, any ID
     - proved, induction depth 2
     - 365 s
     - 51 s
   * - ``clm_host_order window``
     - 64 tags, at most 6 in use, any ID
     - proved, induction depth 2
     - 108 s
     - 16 s
   * - ``clm_host_order full``
     - 64 tags, all usable, chain lemma not built
     - bounded, depth 7
     - 557 s
     - 83 s
   * - ``clm_fifo depth1``, ``depth3``, ``depth4``, ``depth64``
     - 8-bit words, depth 1, 3, 4 and 64
     - proved, induction depth 4
     - 5 to 14 s
     - 0 to 2 s
   * - ``clm_ret_xbar small``
     - 4 hosts, 2 ports, weights 0 to 2, progress not checked, up to 3
       lines a port and host
     - proved, induction depth 14
     - 70 s
     - not measured
   * - ``clm_ret_xbar large``
     - 16 hosts, 8 ports, any weight, progress not checked, up to 3 lines a
       port and host
     - bounded, depth 4
     - 31 s
     - not measured
   * - ``clm_rr_arb n4``, ``n16``, ``n64``
     - 4, 16 and 64 requesters
     - proved, induction depth 2
     - 3 to 9 s
     - 0 to 2 s
   * - ``clm_extent_map tiny``
     - 2 hosts, 4 forward map and 4 ownership entries
     - proved, induction depth 4
     - 5 s
     - 2 s
   * - ``clm_extent_map small``, ``large``
     - the small and large builds
     - proved, induction depth 4
     - 8 s and 16 s
     - 3 s and 12 s
   * - ``clm_port_arb small``
     - 4 hosts
     - proved, induction depth 2
     - 194 s
     - 31 s
   * - ``clm_port_arb large``
     - 16 hosts
     - bounded, depth 6 (ABC ``bmc3``)
     - 555 s
     - 115 s
   * - ``clm_maint small``
     - 4 hosts, 2 ports (the small build), any extent size
     - proved, induction depth 10
     - 35 s
     - 16 s
   * - ``clm_maint large``
     - 16 hosts, 8 ports (the large build), any extent size
     - proved, induction depth 4
     - 77 s
     - 36 s
   * - ``clm_maint_fill small``
     - 4 hosts, 2 ports (the small build), any extent size, watched port
       and line
     - proved, induction depth 6
     - 108 s
     - 64 s

The run shared the machine with synthesis and layout jobs (a load average of
about 30 on 8 cores) and took 918 s of wall-clock time, over the budget of
about ten minutes. The tasks used 708 s of CPU time in all. On an otherwise
idle machine the run is therefore expected to take about five minutes, but
that figure was not measured.

The rows for ``clm_extent_map``, ``clm_maint``, ``clm_maint_fill`` and
``clm_ret_xbar`` are from runs of ``formal/run.sh``, the script of ``make
formal``, with each of these jobs alone, on a machine shared with other jobs.
The crossbar's wrapper counts the lines each port holds for each host (up to
three) and drives the ready, single-line and fill inputs from those counts.

The jobs below were run by ``make formal-deep`` with the same wrappers and
assumptions, two tasks at a time, on the tracker of commit de79cd7, on a
machine shared with layout runs and CI. Their times depend mostly on the
machine's load, so the 6-entry induction is kept outside CI.

.. list-table::
   :header-rows: 1

   * - Job and task
     - Sizes
     - Result
     - Wall
   * - ``deep/clm_tracker entries6``
     - 6 entries, all usable, 4 hosts, any line address
     - proved, induction depth 2
     - 114 s
   * - ``deep/clm_tracker full``
     - 64 entries, all usable, 4 hosts, window lemmas not built
     - bounded, depth 12
     - 1,193 s

Simulation of the concurrent forms
----------------------------------

``make test`` runs one testbench per wrapper. Each runs tens of thousands of
cycles with resets in mid-traffic, checks every concurrent property and
assumption of its wrapper and the unit's own assertions, and fails when its
stimulus did not reach the cases it counts (marked words popped, watched tags
waiting behind older ones, grants, epoch flips, hazards and full trackers).
The tracker and host-order testbenches use windows of 16 entries and 16 tags of
the shipped 64, so that the lemmas are checked in simulation as well. The
tracker testbench slows its memory in every other phase of 2,000 cycles, so
that entries on many lines queue for the pickers, and fails unless a marked
entry was passed over at least 8 times.

``clm_maint_props_tb`` runs the maintenance wrapper at 4 hosts and 2 ports
for 100,000 cycles. The busy inputs rise and fall at random, independent of
the operations, and every zero-fill write completes after a random delay, a
few with an error so that passes are run again. It fails unless at least 50
watched releases completed, 8 of them with zero-fill, and the watched release
waited at its fence for at least 1,000 cycles.

``clm_maint_fill_props_tb`` runs the zero-fill wrapper with the same stimulus
for 200,000 cycles, with a reset every 10,000 cycles. After each reset it
takes a new setting and a new watched line, which is in turn the first line
of the extent on the watched port, the last line and a random line. It fails
unless at least 8 passes of the watched release ended, 2 of them with the
last line watched. At seed 1 it counted 169 passes, 58 of which were passes
of the watched release that ended, 23 of them with the last line watched.

``clm_ret_xbar_props_tb`` runs the crossbar wrapper at 4 hosts and 2 ports
for 150,000 cycles with weights of 1 to 4, and of 0 in one draw of ten, so
the quantum reaches 16 and ``ROUND_BOUND`` is 127 there. In turns of 1,000
cycles the weights are held, changed with a chance of 3% per host and cycle,
or changed with a chance of 60%, so that the quantum's timing is checked. It
fails unless it counted at least 1,000 weight changes, 1,000 new rounds of the
watched port and 100 waits of the watched request that began with a negative
deficit. At seed 1 it counted 99,017, 68,703 and 151, and the longest wait
was 13 cycles.

Every property of every wrapper has its concurrent form in these testbenches,
including the lemmas.

Planted faults
--------------

Each property was shown to fail. The faults below are deliberate test bugs.
For every property, a one-line fault was applied to a copy of the RTL, never
to the product, and the proof was run with only that property kept. Every
fault below made the proof fail. Each also made the concurrent form fail in
its testbench at seed 1, except the fault for ``unblocked_offered``: it stalls
the tracker before a marked entry reaches the case at seed 1, and the
concurrent form fails at seeds 3, 5 and 6.

The faults for ``take_bound`` and the ``clm_maint`` properties were run as
bounded proofs (depth 12 at 4 tracker entries, depth 10 at 4 hosts and 2
ports), which found a counterexample to the kept property, except the fault
for ``zero_acked``. A zero-fill pass is at least 512 lines long at 2 ports, so
its end lies beyond any practical bounded run. With that fault, the induction
step of the proof fails on ``zero_acked``, and the concurrent form fails in its
testbench at seed 1. The testbench runs for these faults kept only the one
concurrent property and left out the unit's own assertions, which catch some
of the faults first.

The faults for ``line_single`` and ``issue_in_order`` were also run as bounded
proofs of depth 10 at 4 tracker entries, and those for ``active`` and
``head_oldest`` of depth 8 at 8 tags. Each found a counterexample to the kept
property. The other faults were not run at these sizes.

The faults for the return crossbar were run on its round-robin form, before
it named hosts by deficit round-robin, and have not been run again.
``round_bound``, ``credit_bound``, ``lemma_deficit`` and ``lemma_wait`` have
no planted fault.

.. list-table::
   :header-rows: 1

   * - Property
     - Deliberate fault
   * - ``line_single``
     - a predecessor that has only issued counts as completed
   * - ``issue_in_order``
     - any read completion wakes every waiting entry
   * - ``alloc_free_entry``
     - an entry that holds a completed read counts as free
   * - ``free_count``
     - a read free in the cycle of a write completion is not counted
   * - ``occ_count``
     - a maintenance entry's free is counted against a host
   * - ``busy``
     - busy follows the count one cycle late
   * - ``payload``
     - an allocation that does not issue at once keeps the old payload
   * - ``unblocked_offered``
     - a write completion does not wake its successor
   * - ``active``
     - a released tag stays active
   * - ``watch_id_kept``
     - a tag that joins a chain stores a different ID
   * - ``head_oldest``
     - a tail released in the allocation cycle still links the new tag
   * - ``count``, ``flags``
     - the count misses a pop with a push, full one word early
   * - ``first_out``, ``second_out``
     - a pushed word is stored with bits flipped
   * - ``host_one_port``
     - a port accepts every host that requests it
   * - ``grant_requested``
     - the granted host index is off by one
   * - ``route``
     - the return select always takes port 0
   * - ``wait_bound``
     - a port's pointer never moves
   * - ``grant``, ``fair``
     - the wrap-around pick grants every requester, the pointer stays at
       requester 0
   * - ``epoch``
     - a flip sets the epoch and never clears it
   * - ``lookup_epoch``, ``lookup_entry``
     - the lookup epoch is always 0, the lookup reads the next entry
   * - ``lookup_ready``
     - lookups are not refused while the update port takes their host
   * - ``update_read``, ``own_read``
     - an update read returns host 0's word, ownership writes are dropped
   * - ``init_bound``, ``init_stays``
     - initialization waits for an update, done drops while every host looks
       up
   * - ``tracker_room``, ``quota``
     - a piece may start with one entry or one quota line short
   * - ``adm_single``
     - the share bucket may grant zero-fill in the middle of a piece
   * - ``adm_line``
     - later lines of a write piece skip one line address
   * - ``adm_consecutive``
     - a stop ends a partly admitted piece
   * - ``zero_grant``
     - the zero-fill line address is changed by the load level
   * - ``take_bound``
     - the read picker's pointer never moves
   * - ``fence_done``
     - the fence ignores the tracker count of the last port
   * - ``done_op``
     - the completion carries the operation behind the head
   * - ``zero_after_fence``
     - the walkers also start while the fence is pending
   * - ``zero_acked``
     - a pass ends when every line has been granted, not answered

Every lemma was also shown to fail under a fault of the state it constrains.
These lemmas failed in bounded runs and in their testbenches at seed 1 under
these faults: a picker pointer that clears only the bit above the winner
(``lemma_pointer``), a release queue count that misses a retire in a cycle
with a push (``lemma_queue``), a walker that starts one line short
(``lemma_walker``) and a queued operation stored with a changed bit
(``lemma_marked``).

Each port arbiter prepares its quota fit a cycle ahead, as a table indexed by
the two low bits of the next occupancy and the head's line count (``fit_r``).
The induction of ``clm_port_arb small`` needs ``lemma_fit``, which ties the
entry at the tracker model's occupancy to the quota compare for every line
count, and asks for an empty tracker in the cycle after a reset. In a copy of
the tree whose table ignored the host's own line, the lemma failed in the
props testbench and in a bounded run of the small task (step 3 of 5). With the
lemma, ``formal/run.sh`` proved the small task by induction at depth 2 and
bounded the large task at depth 6 (Results).

The large task of ``clm_port_arb`` runs in ABC (``abc dc2; bmc3``), and the
small task stays in smtbmc with bitwuzla, whose k-induction it needs. With the
ranked arbiter, the large task in smtbmc with bitwuzla once took 892 s wall
(179 s CPU) on a loaded machine, against the 900 s time-out of
``formal/run.sh``. The engines below ran the large task alone under
``nice -n 10`` at the same depth and with the same 8 assertions and 8
assumptions, two to four side by side on the machine loaded by layout and test
runs (load average 19 to 25 on 8 cores). Times are wall and CPU seconds.

=============================  ===================  ==================  ==========================
Engine                         Wall                 CPU                 Result
=============================  ===================  ==================  ==========================
``smtbmc bitwuzla``            664, 760             148, 154            pass
``smtbmc yices``               601, 656             113, 120            pass
``smtbmc boolector``           1,453                                    not finished, stopped
``btor btormc``                841                  150                 at bound 5 of 6, stopped
``smtbmc --syn bitwuzla``      839                  50                  still in synthesis, stopped
``abc bmc3``                   632, 684             129, 136            pass
``abc scorr; dc2; bmc3``       824                  137                 pass
``abc dc2; dc2; bmc3``         598                  103                 pass
``abc dc2; bmc3``              589, 614             103, 102            pass
=============================  ===================  ==================  ==========================

``abc dc2; bmc3`` needs about 30% less CPU than bitwuzla, half of it in
Yosys writing the AIG model (about 50 s CPU, 260 s to 310 s wall under this
load), but on this machine the task still takes more than half of the
time-out. In runs of the arbiter at 4 hosts to depth 6 with a probe that
asserts that a free-running counter differs from N, bitwuzla, yices and ABC
with and without ``dc2`` all failed at N = 4 in step 5 and passed at N = 5,
so the engines check the same steps.

The zero-fill properties were shown to fail under the deliberate faults
below, each applied alone to a copy of the RTL. Every copy was run four ways:
the proof as ``make formal`` runs it, a bounded run of depth 11 with only the
five zero-fill properties kept, and the testbench at seed 1, whole and with
only the zero-fill properties kept (the unit's own assertions, those of the
maintenance wrapper and ``lemma_fill`` left out). At the specified extent
sizes no pass ends within a practical bound, so the bounded runs used a copy
with the minimum extent lowered to 256 B (``EXT_LOG_MIN`` of 8), in which a
pass is 2 or 4 lines long on a port. The bounded run and the reduced
testbench both passed on a copy without a fault. In the proof the base case
passed to its depth of 6 for every fault. An earlier run at depth 10 found
base case counterexamples at step 8 for the line written twice (on
``lemma_fill``) and at step 6 for the short pass and the wrong first line. A
step is a cycle of the solver's trace from reset, and a cycle is a clock cycle
of the testbench.

.. list-table::
   :header-rows: 1

   * - Deliberate fault
     - Proof
     - Bounded, zero-fill properties only
     - Testbench
     - Testbench, zero-fill properties only
   * - the walker's line does not advance on a grant in a cycle with a
       completion, so a line is written twice
     - induction fails on ``lemma_fill``
     - ``fill_once`` fails at step 8
     - ``lemma_fill`` fails at cycle 50
     - ``fill_all`` fails at cycle 12,038
   * - the walker steps two lines on the grant with two lines left, so the
       second-last line is skipped and the line after the extent is written
     - induction fails on ``fill_range`` and ``lemma_fill``
     - ``fill_range`` fails at step 7
     - ``fill_range`` fails at cycle 610
     - ``fill_range`` fails at cycle 610
   * - the walker keeps offering after its last line and steps past the end
     - induction fails on ``lemma_walker``
     - ``fill_range`` fails at step 8
     - the walker's ``a_valid_count`` fails at cycle 611
     - ``fill_range`` fails at cycle 611
   * - the engine starts each walker with one line fewer than the extent
     - induction fails on ``lemma_fill``
     - ``fill_all`` fails at step 9
     - ``lemma_fill`` fails at cycle 48
     - ``fill_all`` fails at cycle 41,664
   * - the engine's first line is the extent's device line, not divided by
       the number of ports in use
     - induction fails on ``fill_range`` and ``lemma_fill``
     - ``fill_range`` fails at step 6
     - ``fill_range`` fails at cycle 48
     - ``fill_range`` fails at cycle 48

The fault that shortens a pass is caught in the testbench only when the last
line is watched, so the testbench watches the first and the last line in
turn. An earlier form of the testbench, which drew the watched line at random
from the whole extent, passed with this fault when reduced to the zero-fill
properties.

Equivalence proofs of waived test bugs
--------------------------------------

A deliberate test bug that survives its test may be waived when the block's
neighbors cannot observe it. Such a waiver is backed by an eqy proof
``formal/eqy/<row>_<unit>.eqy`` of the unchanged RTL (gold) against a copy with
the row of the mutant table applied (gate). ``make eqy`` runs every such proof
through ``formal/eqy/run.sh``, outside CI. The script applies the row to a
copy of ``rtl/`` and stops if the copy does not differ from ``rtl/``. A proof
passes only when eqy reports the designs equivalent and the status of every
partition is a pass. An undecided partition, a time-out (``EQY_TIMEOUT``,
three hours by default) or an error fails the target. Two jobs run by default
(``EQY_JOBS``).

Row m15 changes the PRDATA select of ``clm_mgmt_apb`` from
``read_access && known`` to ``read_access || known``, so the value of a known
register is driven onto PRDATA outside a completed read. This includes the
access phase of a read while PREADY is low, which is the case from the cycle
after the first clock edge that samples ``i_rst_n`` low through the first
cycle after reset, because PREADY is the register ``ready_r``. The proof wraps
the block in ``clm_mgmt_apb_view``, which passes PRDATA only while PSEL,
PENABLE and PREADY are high and PWRITE is low, as a master samples it, and
compares every other output unchanged.

The following nets are left unmatched, so that each is computed inside the
PRDATA partition rather than entering it as a free input:

* the read decode (``known`` and ``read_data``), because the read data of an
  undefined address is zero only inside the decode.
* the access terms (``access`` and ``read_access``), because both are derived
  from ``ready_r``. As free inputs they can disagree with PREADY, and the
  proof then fails on a read with PREADY high and ``read_access`` low, which
  the block cannot produce.

Every partition is proved by the ``sat`` strategy, a temporal induction of at
most 5 steps. Each partition is proved with its matched inputs shared by the
two designs, so together the partitions show that the outputs agree from any
state in which the matched registers agree, which includes the state after
reset.

.. list-table::
   :header-rows: 1

   * - Proof
     - Partitions
     - Result
     - Wall
     - CPU
   * - ``m15_mgmt_apb``
     - 1,302
     - every partition proved
     - 187 s
     - 177 s

The figures were measured by ``make eqy`` with two jobs, on a machine shared
with other jobs. eqy writes four files per partition, so its partitions folder
holds 5,208 files. The proof was also shown to fail in two copies of the tree,
each run through ``formal/eqy/run.sh`` by hand. With the PREADY term removed
from the view, partition ``o_prdata`` is not equivalent and the other 1,301
partitions are proved. Its counterexample reads the STATUS register with PREADY
low, where the test bug drives the register's value and the RTL drives zero.
With the mask removed from the view altogether, partition ``o_prdata`` fails
on a write to the BUILD register, where the test bug drives the register's
value. No target repeats these runs.

Limits
------

* The tracker is proved by induction at 4 entries with all usable (6 in
  ``make formal-deep``) and at 64 entries with at most four in use, and to
  depth 8 with all 64 usable (12 in ``make formal-deep``). The host-order
  chains are proved by induction at 8 tags with all usable and at 64 tags
  with at most six in use, and to depth 7 with all 64. Induction at 8 tracker
  entries, with the present lemmas, is undecided after 40 minutes with yices,
  55 with boolector and 10 with bitwuzla. Larger windows do not finish within
  ten minutes.
  The shipped size with every entry usable stays bounded, because the lemmas
  over all pairs and triples of 64 entries are too large to build.
* The return crossbar is proved by induction at 4 hosts and 2 ports only. At
  16 hosts and 8 ports induction at depth 4 did not finish within 15 minutes,
  nor at depth 3 within 10 with the weight registers in the lemma, so the
  large task is bounded to depth 4.
* The return crossbar's progress (``round_bound``, ``credit_bound`` and
  ``wait_bound``) is not proved. It is checked only in
  ``clm_ret_xbar_props_tb`` and in top-level simulations. The cycle bound of
  ``wait_bound`` depends on the deficit at the start of the wait, which can
  be as low as -2,048.
* The port arbiter is proved by induction at 4 hosts and to depth 6 at 16
  hosts. Induction does not finish within 15 minutes at 8 hosts, nor within
  ten at 16, so 16 hosts stay bounded.
* The lines written by a zero-fill pass are proved at 2 ports only. At 2
  hosts and 8 ports, induction at depth 4 failed on ``lemma_fill`` in a run
  by hand (271 s), and greater depths were not tried. That a pass ends rests on the
  memory port granting every offered line and answering every granted
  write, which is not proved.
* The maintenance proof does not show when a HOST_DOWN completes. This is
  covered by ``clm_maint_tb`` only.
* ``fair`` and ``take_bound`` count grants and takes, not cycles. The tracker
  progress bound over a line is composed as described above, not proved as
  one property.
* Quotas are held constant in the port arbiter proof, so a quota lowered by
  SET_QOS while a host holds more entries than the new quota is not covered.
* The extent map's proof covers the map alone. That management issues no
  update before initialization and keeps updates in range is assumed.
* Deficit round-robin weights, token buckets, the fence boost order and the
  load level are not proved. They are covered by simulation.
