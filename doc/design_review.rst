Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported the faults they could show.
A second reading of the plan against the requirements added the cases in the
second table. Each row gives the failing case, its severity, the fix now in the
design (or the reason for none) and the test or run that covers it. Test names
are those of ``dv/tests/cases/top_tests.txt`` and the unit testbenches in
``dv/unit``.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Small build, XOR fold on, 256 B channel granule: a four-line read at
       device 0x1C0 selects port 1 on both sides of the boundary, both pieces
       go to one port in one cycle and one is lost, so its ID chain and epoch
       count never drain.
     - high
     - A burst is split only when the two sides select different ports;
       otherwise its lines are consecutive in port-local space and stay one
       piece.
     - ``channel`` (fold at a carry, both builds)
   * - 2
     - Port 0 held by refresh fills its trackers and host queues; every host's
       in-order pipeline stalls on a port-0 request and ports 1 to 7 go idle.
     - high
     - Per-port queues are linked lists through the tag store, so linking
       never fails; writes link when their data is complete.
     - ``port_stall``
   * - 3
     - A capped host with four-line pieces at eight ports drives its bucket to
       -32 lines and passes its quota by 3.
     - medium
     - The cap is charged at request entry; a piece starts only if the quota
       and free trackers cover all its lines.
     - ``quota_min``, ``commands`` (quota 48), quota assertions in ``clm_port_arb_tb``
   * - 4
     - The DRAM controller holds AWREADY but takes W: B reaches the host before
       the controller has the address.
     - low
     - The write-accepted notice waits for both the AW and the W handshakes.
     - ``w_before_aw``
   * - 5
     - Small build, 64 KiB release under load: 512 zero lines per port at a one
       eighth share take 4,096 cycles, over the 3,000-cycle target.
     - high
     - Zero-fill also takes the releasing host's own arbitration turns. No
       schedule meets both 3,000 cycles and 80% with one port in use, and that
       setting is measured and listed.
     - ``release_load``, ``release_load_one_port``
   * - 6
     - Host 5 loses its link mid-burst during its own release; HOST_DOWN
       returns BUSY or queues behind the release, which waits forever for the
       partial burst.
     - high
     - HOST_DOWN stops the port and drops unadmitted requests at once, even
       with an operation pending, and completes after the operation ahead.
     - ``release_link_drop``
   * - 7
     - HOST_DOWN frees host 5's unissued write to line L and wakes host 7's
       read while an earlier write is still at the DRAM, so the read can see
       data older than that write.
     - high
     - HOST_DOWN drops only unadmitted requests; admitted lines run to
       completion and their responses are discarded.
     - ``owner_down``
   * - 8
     - A write read lx 12 before the cut-off, stalled before its check, took the
       new epoch, escaped the fence and wrote into the next owner's extent.
     - high
     - The epoch is taken in the cycle of the forward map read and carried with
       the entry; the flip happens in the cycle of the cut-off write.
     - ``release_stalled``, ``make model`` (pipeline model)
   * - 9
     - An unaligned narrow INCR burst of 256 bytes (32-byte beats, eight beats
       at offset 0x20) touches five lines and was refused.
     - medium
     - Bursts of up to 256 bytes touch up to five lines, still at most two
       pieces.
     - ``bursts``
   * - 10
     - Weight 1 everywhere and the heavy host uses 256-byte bursts: one credit
       admits four lines, so it gets 4/19 of each port and the others fall 6%
       short.
     - high
     - Deficit round-robin charges each piece its line count and carries
       balances.
     - ``fairness_64``, ``fairness_256``
   * - 11
     - A host capped at 1 GB/s with 128 lines past the check drains its fence
       at its cap, and the release takes about 3,800 cycles.
     - medium
     - The cap is gated at request entry, and the old-epoch heads of a fencing
       host rank just behind maintenance.
     - ``release_capped``
   * - 12
     - Writes were shown leaving at cycle 8, but their data pull follows the
       grant.
     - low
     - Writes leave after the pull; the pipeline model uses it.
     - ``latency`` (write latency printed)
   * - 13
     - An error log taken round-robin across sources is not oldest first.
     - low
     - The log takes the oldest held event each cycle.
     - ``log_order``

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A read that has read the map entry but waits before its permission
       check is not counted, so the fence passes at once, zero-fill runs, the
       extent goes to another host, and the read then returns that host's
       data.
     - high
     - Lines are counted from the cycle of the map read, with the epoch taken
       in the same cycle, and leave the count if the check fails. The pipeline
       after the map read never stalls.
     - ``fence_stalled_read``, ``release_stalled``, ``make model``
   * - 2
     - A four-line piece waits for four free trackers together while
       single-line pieces of other hosts take every freed tracker, so it and
       a release of its host wait forever. A quota below five blocks a
       five-line piece even on an idle port.
     - high
     - When the turn belongs to a piece that does not fit, the port grants no
       other host until it fits. SET_QOS refuses quotas below five.
     - ``multi_line_starve``, ``quota_min``, ``clm_port_arb_tb``
   * - 3
     - Sharing one extent twice with one host leaves the second mapping valid
       after the first is released, so the host reads the next owner's data.
     - high
     - SHARE_EXTENT returns ALREADY when the host owns or already shares the
       extent.
     - ``share_twice``, ``clm_mgmt_tb``
   * - 4
     - At large extent sizes two dx values give the same device address, so
       two hosts share memory and one release zero-fills the other's data.
     - high
     - ADD_EXTENT and SHARE_EXTENT return BAD_ARG for dx at or beyond the device
       size divided by the extent size.
     - ``dx_limit``, ``clm_mgmt_tb``
   * - 5
     - A zero-fill write answered with an error leaves old data in the extent,
       yet the release completes and the extent can be given to another host.
     - high
     - A failed pass runs once more. A second failure completes the release
       with ZERO_FAIL and keeps the extent RELEASING.
     - ``zero_fail``, ``clm_maint_tb``
   * - 6
     - A host's unlinked write holds its release open, releases of other hosts
       fill the engine queue, and the next release blocks the executor, so the
       HOST_DOWN that would drop the write never runs.
     - high
     - A release that finds the engine queue full returns BUSY. HOST_DOWN uses
       a pending bit per host and always executes.
     - ``hostdown_queue_full``, ``clm_mgmt_tb``

Reading of the landed design
----------------------------

A reading of the RTL and testbench as built, after every unit ran at the top
level, found the cases below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - ARREADY and AWREADY were computed from ARADDR, ARLEN, ARSIZE and
       ARBURST (and the AW fields) in the same cycle, through the burst check,
       the line count and the free-slot select. The link layer in front then
       sees a combinational path from its outputs back to its inputs across
       the block boundary.
     - medium
     - AR and AW each end in a two-entry input register. Ready is the
       register's own state, gated by initialization, the stop and the token
       bucket, which are flops. Tags and buffer lines are allocated in cycle
       1 from the register, and the decode stage takes the allocated request
       directly, so a read still reaches the memory port in 8 cycles. A host
       can have 66 reads and 66 writes outstanding.
     - ``make elab`` (``scripts/unit_paths.tcl`` finds no payload input in
       the cone of a ready), ``latency``, ``read_capacity``,
       ``clm_host_port_tb``
   * - 2
     - The sustained rate of a memory port was not stated, and no test mixed
       reads and writes at full load, so a port that could not admit a line
       a cycle with both directions in use would have passed.
     - low
     - The specification states one admitted line a cycle per port, reads and
       writes together, with R and W carrying a line a cycle each.
     - ``mem_util_mixed``
   * - 3
     - A DRAM controller that kept running across a block reset could answer
       a transfer from before the reset. The specification said nothing of
       such a response or of a write whose AW or W was taken on the first
       reset edge.
     - medium
     - The controllers must be reset with the block and discard a half-sent
       write. An R or B whose ID has no outstanding line of its kind is
       dropped and logged as a memory error with the address all ones.
     - ``reset``, ``reset_queued``, ``stray_response``, ``clm_mem_port_tb``
   * - 4
     - ``release_load_one_port`` was listed as missed after one attempt, yet
       it programmed a zero-fill share below what the 80% budget allows.
     - medium
     - The test programs SET_ZERO_SHARE 48/256, three steps under 51/256, the
       largest share that keeps the other hosts at 80% at the steady rate, and
       prints the fence cost.
     - ``release_load_one_port``
   * - 5
     - RUSER and BUSER were checked exactly only in ``commands``. A load level
       stuck at 0 or taken from the wrong port would pass every other test.
     - low
     - The scoreboard checks every level against the bounds that the
       thresholds allow from its own count of lines queued and in flight.
     - ``random``, ``mem_util``, ``mem_util_mixed``, ``fairness_64``,
       ``fairness_256``, ``release_load``, ``release_load_one_port``
   * - 6
     - The top module carried no assertions, so a memory port that changed
       its AW payload while waiting, or reused a tracker ID still at the
       DRAM, was caught only if a test happened to see the data go wrong.
     - low
     - ``clm_pmc`` checks valid held and payload stable on every memory AR,
       AW and W and every host R and B, and at most one outstanding access
       per memory ID.
     - every top-level test
   * - 7
     - Extents were mapped once before traffic in the random test, so no test
       ran ADD_EXTENT, SHARE_EXTENT, RELEASE_EXTENT, SET_QOS and SET_WINDOW
       against random traffic, link drops and misbehaving DRAM models.
     - medium
     - A fabric-manager stream of those commands runs against random traffic
       with HOST_DOWN and HOST_UP, latency, backpressure, refresh and poison,
       with every scoreboard check on.
     - ``churn`` (three seeds per build), ``make regress``
   * - 8
     - The gate-level smoke test ran on a copy of the netlist in which every
       cell instance was rewritten as its function, and the copy was never
       compared with the netlist that synthesis wrote.
     - medium
     - Icarus cannot compile the class testbench, and Verilator's time on the
       platform's cell models grows faster than the cell count, so the smoke
       test still runs on the rewritten copy. ``syn/gates.sh`` now proves that
       copy equivalent to the netlist module by module (``dsec`` or ``cec`` in
       ABC, cell functions from the liberty files, every flop starting at 0)
       before the smoke test runs, and fails on any module not proved.
     - ``make gates``
   * - 9
     - The layout and synthesis documents told the history of each run
       (attempts, replays, dies and pins tried) instead of how the flow is set
       up, and the known-issues rows of the README were paragraphs.
     - low
     - Both documents describe the flow, its constraints and settings with
       their reasons, and give results tables with the make target and commit
       of each figure. Each known issue is one line and its reason.
     - reading
   * - 10
     - ``chan_r`` in the host port, which steers every request to a memory
       port, had no reset and held X until the first clock after reset.
     - medium
     - It takes the block reset with the channel interleave's reset values,
       and ``a_chan_range`` checks it against the build.
     - ``clm_host_port_tb``, every top-level test
   * - 11
     - ``clm_mgmt_exec`` held about 700 lines of logic, past the guide of 600
       per file, with a 200-line block of command checks.
     - low
     - The command checks are their own module, ``clm_mgmt_check``. A Yosys
       equivalence run of ``clm_mgmt`` at the small build's parameters
       proved the split unchanged (16,296 equivalence cells, outside CI).
     - ``clm_mgmt_tb``, management top-level tests, test bug m03
   * - 12
     - The fence proof did not show that a zero-fill pass writes every line of
       its extent. A walker that skipped a line or stopped one short would
       have passed it.
     - medium
     - ``formal/clm_maint_fill.sby`` proves by induction at the small build
       that every line of the extent on a port is written once and nothing
       outside it, with a concurrent twin in Verilator. Five deliberate
       walker and engine faults each fail the proof and the twin.
     - ``make formal`` (``clm_maint_fill``), ``clm_maint_fill_props_tb``
   * - 13
     - The scripts had grown to about 2,200 lines against a few short files
       that call the standard tools.
     - low
     - The timing, coverage, test-bug, test and layout report scripts were
       shortened from 1,463 to 1,146 lines, keeping every check that can fail.
       They remain longer than a few short files.
     - ``make test``, ``make coverage``, ``make mutants``
   * - 14
     - A zero-fill share that does not divide 256 took one grant in every
       ceil(256/share) cycles, 1/6 of the port at share 51 instead of 51/256,
       because the share bucket was clamped at one line.
     - low
     - The bucket keeps its remainder past a grant and saturates at its width.
       ``release_load_one_port`` moved from share 51/256 to 48/256, because
       51 now takes its full share and leaves the other hosts at the 80%
       bound.
     - ``qos_zero_share``, ``clm_port_arb_tb``
   * - 15
     - The layout gave a unit's input-to-output path one unit share on the
       premise that both neighbors register its ends, but the return grant
       ran from a memory port's lists through the return crossbar's arbiter
       into the memory port's list heads and tracker frees in one cycle, and
       the read line from the crossbar's multiplexer into the host port's
       read path before a register. By the budget's split the grant needed
       3,573 ps.
     - medium
     - The crossbar matches a cycle ahead, on the lines the ports will hold
       when its grant reaches them, and sends the grant from registers, with
       the same grants as before. The return lists keep each head's
       successor and fields in registers. The constraints give the inner
       steps of both return paths their shares, so that each adds up to one
       period. The QoS allocation into the tracker is not fixed and is a
       known issue.
     - ``make elab`` (``scripts/unit_paths.tcl`` finds no input in the cone
       of the grant), ``formal/clm_ret_xbar.sby`` (``same_grant``),
       ``make pnr-clm_ret_xbar``, ``make pnr-clm_mem_port_ret``
   * - 16
     - Small build, both memory ports in use, host 0 at weight 2 and hosts 1
       to 3 at weight 1, every host keeping 64 single-line reads
       outstanding: host 0 took 25% of each port's reads instead of 40%. A
       read holds its tracker entry and reorder line until its line is
       returned, the return crossbar chose among hosts in plain round-robin,
       and host 0's lines waited at the ports until its reorder lines ran
       out. The host port's three front pieces per port and its slot
       allocator, which lost a cycle on a slot still in use, also left a
       busy host without a head at its turn.
     - medium
     - Each port returns its read lines by deficit round-robin with the
       hosts' weights, and charges every line it returns. The host port
       keeps four front pieces per port, and a single-line request moves the
       next slot straight on to a free one.
     - ``qos_weight_ports``, ``qos_weight_reads``, ``qos_weight_writes``,
       ``qos_weight_rready``, ``formal/clm_ret_xbar.sby``
       (``same_grant``)
