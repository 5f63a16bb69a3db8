Colima-PMC top-level test plan
==============================

The top-level testbench drives ``clm_pmc`` through its ports only. It has
behavioral models of the hosts, the DRAM controllers and the fabric manager,
and one transaction-level reference model. The model and the tests are written
from the Colima-PMC interface specification. Expected values come from the
model and from the memory models' own contents, never from the design.

Testbench
---------

The top module ``clm_tb_top`` takes the build parameters of ``clm_pmc``
(``NUM_HOSTS``, ``NUM_PORTS``, ``DEV_AW``, ``FMAP_ENTRIES``, ``OWN_ENTRIES``)
with the large build as default. The classes live in package ``clm_tb_pkg``.
Agents sample the ports at the rising edge of the clock and drive them at the
falling edge.

.. list-table::
   :header-rows: 1

   * - Part
     - Class
     - Role
   * - Host agent
     - ``clm_tb_host``
     - AXI4 master per host port. Queued reads and writes of any burst type,
       size, length and alignment, random write strobes, ID reuse, random
       RREADY and BREADY, gaps between requests, and a dropped link, which
       stops driving every channel at once.
   * - DRAM model
     - ``clm_tb_dram``
     - AXI4 slave per memory port. Sparse contents by port-local line, fixed
       or random latency, random backpressure on every channel, refresh stalls,
       a forced stall window, poison and error responses (random or on chosen
       lines), out-of-order completion across IDs, and optionally W before AW.
       It keeps the last accesses of every line in order, holds an R or B
       until RREADY or BREADY is high, is reset with the block, and can send
       R and B responses with no transfer behind them.
   * - Fabric manager
     - ``clm_tb_fm``
     - APB master. Each access stays in its access phase until PREADY is
       high. One task per command writes ARG0 to ARG3 and CMD and waits
       for the response. An interrupt service reads responses and completion
       records whenever ``o_irq`` is high.
   * - Reference model
     - ``clm_tb_model``
     - Windows, interleave removal, logical bases and shares, forward maps
       with the history of every entry, the ownership table, the channel
       interleave and its inverse, the expected status of every command and
       the operations in flight.
   * - Scoreboard
     - ``clm_tb_scoreboard``
     - Matches every host request, memory access, response and log entry
       against the model.
   * - Test library
     - ``clm_tb_test`` and subclasses
     - One class per test, chosen by ``+test=<name>``.

A test is added as a subclass of ``clm_tb_test`` with a ``body`` task and one
line in ``clm_tb_create_test``. The class ``clm_tb_traffic`` generates random
legal or illegal requests of one host over the extents that the test mapped.

Checks
------

Every test runs every check below, except the load-level bounds, which run in
the tests named in their row. A failure calls ``$fatal`` with the cycle and the
request, and a cycle watchdog ends a test that hangs. With ``+ready_rule_report``
a failure of the ready rule below is printed instead and fails the test at its
end, so that the test's own checks show what the fault leads to. A passing test
prints ``PASS <name>`` and the counts of its cover points.

.. list-table::
   :header-rows: 1

   * - Check
     - How
   * - Address translation
     - Each memory access is mapped back to a device line through the inverse
       channel interleave and must match a request of a host whose forward map
       entry allowed it (a write by its merged strobes and data), or a
       zero-fill write of an owner release in progress.
   * - Isolation in time
     - A forward map entry keeps the window of cycles in which each change may
       have happened. A request accepted at cycle a and answered at cycle r may
       have seen any value that the entry held between a and r. An access of a
       released holding after the release completed, or after its zero-fill
       began, fails.
   * - One access per line
     - The DRAM model fails on an AR or AW to a line with an access
       outstanding, or on an ID reused while outstanding.
   * - Read data
     - Every line of a read is matched to one memory read of its device line
       with the same data (OKAY) or with poison or an error (SLVERR on that
       line's beats). Every beat carries the whole line.
   * - Order per line
     - Writes of one host to one line reach memory in AW order. Reads of one
       host to one line see non-decreasing versions in AR order. A read issued
       after a B of a write to its line returns that write or a later one.
   * - Write response
     - B OKAY comes only after every line of the write had its AW and W
       handshakes at memory. A failed write reaches no memory.
   * - Responses
     - Exactly one response per accepted request, in request order per ID,
       AxLEN + 1 beats with RLAST on the last, no interleaved bursts, no gap
       after a beat, and R and B held while stalled. Errors carry zero data and
       level 0.
   * - Ready
     - After INIT_DONE has been read, ARREADY must be high while at most one
       read of the host is unanswered, and AWREADY while at most one write is,
       because the input register then has room. The check is off for a host
       that is down, for a host from its HOST_UP until the response is read,
       and for a host that has been given a nonzero cap. It is on again from
       cycle T + 4 of a SET_QOS with a cap of 0 that is answered OK, with T
       the last cycle in which the executor can take it.
   * - Load level
     - In ``random``, ``mem_util``, ``mem_util_mixed``, ``fairness_64``,
       ``fairness_256``, ``release_load`` and ``release_load_one_port``, the
       RUSER and BUSER of a request answered through memory must lie between
       the levels of two line counts of each port that served it. The counts
       are taken over the cycles from the host handshake to the first cycle of
       VALID at the memory port, which contain the admission and the seven
       cycles before it. The lower count is the lines between their address
       handshake and their response at the DRAM model. The upper count is the
       lines from their host handshake until their first read beat at the
       host, or until four cycles after their write's B has reached both the
       memory port and the host, plus 64 tracker entries while a zero-fill may
       run. Every threshold set that may have been in force in those cycles is
       allowed.
   * - Executor timing
     - The testbench bounds the cycle T in which the executor takes each
       command from the executor's cycle table, the command queue and the
       pops of the response FIFO, as described below. Every read of STATUS
       must show a response level within those bounds, and a response must
       not be read before its cycle T plus its table cycles. A completion
       record must not be read before the earliest cycle in which the command
       that started its operation can leave the executor. A command whose
       lower bound on T passes its upper bound fails the test.
   * - HOST_DOWN
     - The host port stops in cycle S = T + 2. Up to cycle S - 1 every check
       of an up port holds, and a sign of the stop (a withdrawn R or B, a
       burst cut short, or a ready that the ready check requires high held
       low) fails. From cycle S until HOST_UP, AWREADY, WREADY, ARREADY,
       RVALID and BVALID must all be low. A sign seen while S is still
       bounded is checked again once the bounds close in. A refused
       HOST_DOWN must not stop the port. Requests handshaken by cycle S - 1
       and unanswered may be dropped. At the completion no access of the host
       is outstanding at any memory port and none appears later.
   * - Release and zero-fill
     - An owner release writes every line of the extent once per pass, a
       second pass follows an error, and the completion status follows the
       errors. At the completion every line of the extent reads zero at
       memory.
   * - Commands
     - The status of every command must be one that the model allows, and the
       effect follows the status. Responses come in command order, completion
       records name their operation, host, dx and lx.
   * - Error log
     - Every entry must match an expected event (type, host, port, ID, address
       and a timestamp window). Entries are ordered by timestamp and then by
       source. Entries read plus LOST must account for every event.
   * - Reset
     - No host port is ready and no memory port drives VALID from the second
       cycle of a reset, and no host port is ready before INIT_DONE. At the
       first edge of a reset at most one line of a memory port has its AW
       without its W, or its W without its AW.
       Initialization takes at most 2,048 cycles in the large build.
   * - Ready rule
     - In every cycle from the second edge of the run, PREADY and the RREADY
       and BREADY of every memory port must equal ``i_rst_n`` as the edge
       before sampled it. They are therefore low from the cycle after the
       first edge of a reset through the first cycle after it, and high
       otherwise. The DRAM model fails on an R or B handshake in those
       cycles.

Tests
-----

Each test runs as ``sim +test=<name> +seed=<n> +verilator+rand+reset+2`` on the
large and the small build. ``model_selftest`` checks the model against worked
examples of the interface specification and needs no design.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``model_selftest``
     - The six-way window, SET_WINDOW and ADD_EXTENT as typed, burst rules, the
       channel interleave and its inverse at every setting, the split example,
       three-way and twelve-way shares at 16 KiB and the statuses of the
       commands as typed.
   * - ``smoke``
     - One host writes and reads single lines on every port and multi-line
       bursts through the map.
   * - ``latency``
     - One read and one write at a time on every port; prints the cycles from
       the host handshake to AR valid at memory and from R to RVALID, and the
       write figures.
   * - ``random``
     - Every host over owned, shared read-write and shared read-only extents
       through a twelve-way and a one-way window, illegal requests, memory
       with varying latency, backpressure, refresh, poison and errors.
   * - ``interleave``
     - Every number of ways at every granule from 256 B to 16 KiB, with the
       first and last granule of each window, narrow unaligned bursts, wrong
       positions, bursts across a granule and addresses next to each window.
   * - ``bursts``
     - The five-line 256-byte narrow burst, unaligned INCR, WRAP of every
       length, narrow beats of every size, exclusive access, random narrow
       bursts.
   * - ``channel``
     - Every channel setting the build allows (P, G, fold), each after a
       reset, with bursts split across two ports and bursts across a fold
       carry that stay on one port.
   * - ``same_id``
     - Requests of one ID spread over every port with varying memory latency.
   * - ``errors``
     - Every decode error and isolation violation, reads and writes, and
       memory errors on a read and a write, with their log entries.
   * - ``log_order``
     - Errors of several hosts in one cycle together with poison on two ports.
   * - ``log_overflow``
     - 100 events from one host with the log unread (64 logged, one held, 35
       lost), INT_STATUS.LOST and LOG, then four hosts at once.
   * - ``map_update``
     - Host 0 streams reads while host 1's map is updated (no lost AR cycle,
       no added latency), then host 2 runs while its own extents are released
       and added again.
   * - ``port_stall``
     - Memory port 0 stalls for 500 cycles with requests of every host on it;
       every other port must carry data at least every 40 cycles.
   * - ``w_before_aw``
     - Memory that takes W before AW, random traffic.
   * - ``poison_split``
     - A 256-byte burst split across two ports with poison on the second
       piece, in full and narrow beats.
   * - ``sharer_read``
     - A read-only sharer reads a line while its owner writes it; every read
       returns one whole written line.
   * - ``owner_down``
     - Owner and read-write sharer write one line in chains; the owner's link
       drops and it is taken down, then brought up.
   * - ``host_down_live``
     - A host keeps its link and its two-line reads and writes, with RREADY
       and BREADY low in 30% of the cycles, while its HOST_DOWN waits in the
       command queue behind a full response FIFO for 400 cycles. The port
       must keep answering and must not stop in that time. The FIFO is then
       read while the last memory port stalls, the port stops under traffic,
       and the host is brought up again.
   * - ``reset``
     - Reset of the block in mid-traffic, an AR held through reset, APB access
       in the first cycle, a command queued during initialization, and the
       first access at every memory port.
   * - ``reset_queued``
     - As ``reset``, with the memory ports holding AR and AW back until no
       memory transfer is outstanding, so that every request in flight waits
       inside the block at the reset.
   * - ``commands``
     - Every command as typed in the requirements (hosts 5 and 7 become 1 and
       3 in the small build) with its effect, the cap and quota limits, load
       levels, every error status, a full command queue, the register map and
       ZERO_FAIL.
   * - ``mem_util_mixed``
     - Every host keeps 64 single-line reads and writes outstanding, half
       each, at random lines of its four extents, with memory at a fixed
       40-cycle latency and no backpressure. Prints for every memory port the
       share of cycles with data on R, on W and on either. Fails when a port
       admits a line (an AR or AW) on fewer than 90% of the cycles.
   * - ``release_load_one_port``
     - Release of a 64 KiB extent under full load with every line on port 0
       (P = 0) and the zero-fill share at 48/256, three steps under 51/256, the
       largest share with which every other host keeps 80% of its bandwidth
       at the steady rate. Prints the cycles from the
       write of CMD to the first zero-fill write (the fence), from there to the
       last zero-fill B, and to the completion read.
   * - ``reset_first_cycle``
     - Reset of the block and its DRAM controllers in mid-traffic, with the
       DRAM models taking W beats slowly so that a write may be half sent at
       the reset. In the first cycle after the reset an APB read of ID starts,
       which must complete in the next cycle without a wait state, and two
       hosts present a read and a two-beat write, which are taken after
       INIT_DONE and answered DECERR. Every port is then written and
       read, and random traffic runs.
   * - ``stray_response``
     - A reset in mid-traffic, during which every DRAM model returns an R and
       a B. Each must be held until the second cycle after the reset, taken
       then and logged like the strays below. With the block idle after
       initialization, every port then returns, one at a time, R beats (OKAY,
       poison and SLVERR) and B responses (OKAY and SLVERR) on IDs that have
       no outstanding line, and port 0 returns an R on the ID of a write
       waiting for its B and a B on the ID of a read waiting for its R. No
       host response may follow. Each of them must give one memory-error
       entry of host 0 with its port, its ID and the all-ones address, none
       may be lost, the held read and write complete normally, and every port
       and random traffic are then served with correct data. Host traffic runs
       on across the reset into hosts with no window, and the decode errors it
       loses at a host's holding register are left to the scoreboard's log
       accounting, so LOST must only not rise after that.
   * - ``reset_apb_write``
     - A write of 0x1F to INT_ENABLE with its setup phase in the second cycle
       of a nine-cycle reset of the block alone and its access phase in the
       third. It must complete in the second cycle after the reset, and
       INT_ENABLE must then read 0x1F.
   * - ``reset_apb_cmd``
     - As ``reset_apb_write`` with a READ_LOG written to CMD. The write must
       complete in the second cycle after the reset, and the command must be
       answered LOG_EMPTY after initialization.
   * - ``reset_late_response``
     - A reset in mid-traffic while every DRAM model holds at least two reads
       and two writes. The models are kept out of the reset and show the R
       of their oldest read and the B of their oldest write from the second
       cycle of the reset. Neither may be taken before the second cycle after
       the reset, and both must be taken then and logged as responses with no
       outstanding line. Every port is then written and read, and random
       traffic runs.
   * - ``reset_first_held``
     - A write of INT_ENABLE with its access phase in the first cycle after an
       eight-cycle reset, and a stray R and B at every memory port shown from
       that cycle. Each must be held one cycle and completed in the second
       cycle after the reset, the write must take effect, and the R and B
       must be logged.
   * - ``qos_quota``
     - One memory port holds every read at memory while the hosts queue more:
       one host at quota 7 in single lines and at quota 10 in four-line
       pieces, then two hosts at quotas 5 and 59, which fill every tracker
       entry. Each host must hold exactly the lines its quota covers in whole
       pieces. The held lines are then let through one at a time, and the
       host that owned each one must get exactly the pieces that now fit its
       quota, the first AR within six cycles of the R and the lines of a piece
       in consecutive cycles, while no other host gets any.
   * - ``qos_quota_change``
     - As ``qos_quota`` with one host at quota 20, raised to 48 and then
       lowered to 8 with 48 lines in flight. No piece may be admitted until
       fewer than 8 lines remain.
   * - ``qos_cap``
     - One host at caps 16, 75 (half writes), 1, 128 and 75 in four-line
       reads. The requests taken in the first 64 cycles after an idle spell
       that fills the bucket, and the lines taken and delivered over 4,096 or
       8,192 cycles, must lie within the bounds of the token bucket rule.
   * - ``qos_cap_zero``
     - Nine four-line reads at a cap of 1 leave the bucket about four lines in
       debt, and one more read waits with ARREADY low. A SET_QOS with a cap of
       0, taken in cycle T, must leave ARREADY low in cycle T + 3 and raise it
       in cycle T + 4. A cap of 1 set afterwards must start from a full
       bucket, so that 32 to 36 single-line reads are taken in its first 200
       cycles.
   * - ``qos_weights``
     - Two hosts at weights 1:3, then three at 1:2:5, keep 64 single-line
       reads outstanding on one port with memory at a fixed 30-cycle latency.
       Each host's share of the lines delivered over 10,000 cycles must lie
       within 5% of its weighted share, and the port must carry at least 0.95
       lines a cycle.
   * - ``qos_back_to_back``
     - One host, then two hosts together at weights 1 and 2, then two hosts
       in alternate cycles issue a single-line read every cycle to one port.
       Every read takes exactly one memory read, the port's ARs span no more
       cycles than the hosts' handshakes, the hosts at weights 1 and 2 stay
       within two rounds of each other, and the alternating hosts alternate
       at memory. Writes of one host to two lines, back to back with reads
       between, leave each line with its last write.
   * - ``qos_zero_share``
     - An idle host at weight 1 releases 64 KiB extents on one port (P = 0)
       while two hosts at weight 255 keep the port busy, at zero-fill shares
       32, 256 and 51 over the whole pass and 1 over 12,800 cycles. The
       zero-fill writes must take the programmed share of the port's cycles,
       plus at most the turns of the releasing host, within 5%.
   * - ``qos_weight_ports``
     - Two memory ports in use (P = 1, G = 8, no fold) with memory at a fixed
       20-cycle latency. Hosts 0 to 3 keep 64 single-line reads outstanding
       on 64 IDs at random lines of their four extents, host 0 at weight 2 and
       the others at 1, then the same with writes. Then every host of the
       build reads, with hosts 2, 7 and 13 at weights 2, 3 and 4 in the large
       build and hosts 1 and 3 at weight 2 in the small one. Each host's share
       of the reads or writes that reach each port over 10,000 cycles must lie
       within 5% of its weighted share. Every share and each port's lines a
       cycle are printed. The large build's row is listed as a known issue.
   * - ``fairness_ports_64``, ``fairness_ports_256``
     - The fairness target with every memory port in use at the reset channel
       setting and memory at a fixed 40-cycle latency. Hosts 1 and up keep 64
       single-line reads outstanding at random lines of their 16 extents.
       Host 0 always has a read waiting at AR, in ``fairness_ports_64`` a
       single line, and in ``fairness_ports_256`` a 256-byte read at a random
       256-byte position of a 4 KiB page, a third aligned, a third 32 bytes in
       with four full beats and a third 32 bytes in with eight 32-byte beats.
       Four times its share is taken as ``4 * NUM_PORTS / NUM_HOSTS`` lines a
       cycle (2 in both builds), which host 0 offers only in 256-byte reads,
       because a host port takes one request a cycle. After 3,000 cycles,
       every host's lines delivered over 100,000 cycles must lie within 5% of
       the mean over the hosts. Lines delivered are those of the requests
       answered through memory whose last beat reached the host in that time,
       each request counting the lines it touches, as in ``fairness_64``.
       Each port's share of host 0 is printed. ``fairness_ports_256`` is
       listed as a known issue.
   * - ``qos_weight_reads``
     - Every memory port of the build in use (P = 1 or 3, G = 8, no fold),
       memory at a fixed 20-cycle latency. Busy hosts keep 64 single-line
       reads outstanding on 64 IDs and send them to the ports in turn, at
       random lines. The small build runs 1:2:3:4 and 2:1:1:1, then 2:2:1 with
       host 3 idle at weight 6. The large build runs 1:2 and 1:1:2:2 repeated over the 16
       hosts, then hosts 0 to 11 at weight 1 with hosts 12 to 15 idle at
       weight 8. At every port, each busy host's share of the reads of the
       busy hosts over 10,000 cycles must lie within 5% of its weight over the
       weights of the busy hosts, and an idle host must have no line.
   * - ``qos_weight_writes``
     - As ``qos_weight_reads`` on two ports (P = 1), with writes only and then
       half writes, counting AW and AR handshakes together: 1:1:2:2 and 2:1:1:1
       writes and 1:2:3:4 mixed in the small build, and 1, 1, 2, 2, 3, 4, 1, 1, 2, 2, 3,
       4, 1, 2, 3, 4 for hosts 0 to 15 in the large build.
   * - ``qos_weight_rready``
     - As ``qos_weight_reads`` on two ports with some hosts holding RREADY low
       at random: in the small build hosts 0 and 1 at 40% and 60% with weights
       3:1:1:2, and in the large build hosts 0, 5 and 13 at 30%, 10% and 50%
       with the weights of ``qos_weight_writes``. The expected rates come from
       water filling over two lines a cycle. A host whose RREADY rate lies
       below its weighted rate (hosts 0 and 5) fills its reorder buffer, has
       no work queued most of the time and gets what its RREADY takes. It must
       take a line in at least 90% of its cycles with RREADY high, and the
       other hosts' shares among themselves must lie within 5% of their
       weights. A slow host whose RREADY rate lies above its weighted rate
       must get its full share.
   * - ``host_down_comp_first``
     - HOST_DOWN of an idle host whose response is settled after its
       completion record has been read, and of a host with reads at memory
       whose completion record is read while the response interrupt is
       disabled. Both responses must be OK.
   * - ``host_down_cycles``
     - HOST_DOWN of an idle host with the executor idle, twice, with STATUS
       read in cycles T + 3 and T + 4. It must be taken in cycle A + 1, where
       A is the access phase of its CMD write, and the response level must be
       0 and then 1. HOST_DOWN is then queued behind SET_WINDOW of another
       host that leaves three windows of ways 3 and one of ways 1 (73 cycles),
       SET_QOS (3) and ADD_EXTENT (13), and must be taken in cycle
       A + 1 + 89, where A is the access phase of the CMD write of SET_WINDOW.
       The port of the idle host must stop in exactly cycle T + 2 each time.
   * - ``exec_cycles``
     - HOST_DOWN of an idle host that keeps its link is queued behind
       SET_WINDOW of another host that leaves seven windows of ways 3 (133
       cycles), RELEASE_EXTENT answered NOT_MAPPED (8), ADD_EXTENT answered
       NOT_FREE (12), and HOST_UP of a third host and READ_LOG, both answered
       OK (4 each). It must be taken in cycle A + 1 + 161, where A is the
       access phase of the CMD write of SET_WINDOW. HOST_DOWN then waits
       behind eight unread responses and must be taken in cycle P + 1, where P
       is the access phase of the RESP_POP write of the first. Last, HOST_DOWN
       of the third host is queued behind the same SET_WINDOW and ahead of the
       same release and add, and the HOST_DOWN of the idle host behind them
       must be taken 3 cycles after the sum of the rows, because the finished
       HOST_DOWN is taken ahead of it. Each time the port must show ready up
       to cycle T + 1 and no ready from cycle T + 2.
   * - ``host_down_tail``
     - A five-line narrow read of an owner, taken 7 to 12 cycles before the
       stop of its HOST_DOWN, while memory port 0 is stalled, and two reads of
       the piece's last line by two sharers, taken in cycle S + 1, S + 2 or
       S + 3. The completion record is read after both sharer reads are
       answered. Every round's handshake cycles and stop cycle are checked,
       and each of S + 1 to S + 3 must give a dropped read whose last line
       was admitted in cycle S or later.
   * - ``host_down_tail_prompt``
     - The same rounds with the completion record read at once. It fails on
       the scoreboard's claim of memory reads and is a known issue (see
       Limits of the checks).
   * - ``churn``
     - Random traffic of every host (reads, writes, narrow and multi-line
       bursts, reused IDs, illegal requests) while the fabric manager issues
       a random stream of ADD_EXTENT, SHARE_EXTENT, RELEASE_EXTENT, SET_QOS,
       SET_WINDOW on windows 4 to 7, which carry no traffic, HOST_DOWN after
       a dropped link, HOST_UP and READ_LOG, some with arguments out of
       range. Memory latency, backpressure, refresh, stall windows, poison
       and error rates change every few thousand cycles, and some owner
       releases meet failed zero-fill writes. ``make test`` runs seeds 1 to
       3, and ``make regress`` runs seeds 1 to 20 in each build.

Cover points
------------

The scoreboard counts the points below and prints them at the end of each
test. ``make coverage`` adds the counts of every test of ``make test`` and
reports each point as hit or missed, and a missed point fails the target.

.. list-table::
   :header-rows: 1

   * - Group
     - Points
     - Tests
   * - Commands and statuses
     - ``command.<opcode>.<status>`` for each pair in the table of command
       points
     - ``commands``, with the others for OK
   * - Interleave settings
     - ``interleave.ways<w>.gran<g>`` with <w> one of 1, 2, 3, 4, 6, 8, 12
       and 16 and <g> from 8 to 14
     - ``interleave``
   * - Bursts
     - ``burst.wrap``, ``burst.narrow``, ``burst.unaligned``,
       ``burst.exclusive``, ``burst.lines1`` to ``burst.lines5``
     - ``bursts``, ``random``
   * - Split and fold
     - ``channel.split``, ``channel.fold_one_piece``
     - ``channel``, ``poison_split``
   * - Hazards
     - ``hazard.line_chained``: an access issued within four cycles of the
       previous one to its line
     - ``random``, ``sharer_read``, ``owner_down``
   * - Fences
     - ``release.with_traffic``, ``release.owner``, ``release.sharer``,
       ``release.second_pass``, ``release.zero_fail``
     - ``map_update``, ``commands``
   * - Host-down
     - ``host_down.with_traffic``, ``host_down.request_dropped``,
       ``host_down.complete``, ``host_down.stop_seen_ready``,
       ``host_down.read_ordered``, ``host_down.read_tail_contended`` (a
       dropped read whose last line was admitted in cycle S or later, on a
       line that other hosts read after the stop)
     - ``owner_down``, ``commands``, ``hostdown_queue_full``, ``churn``,
       ``host_down_tail``
   * - Executor timing
     - ``host_down.exact`` (T of a HOST_DOWN known to the cycle),
       ``host_down.stop_exact`` (the port held stopped from an exact S),
       ``host_down.queued_exact`` (exact T behind commands ahead),
       ``host_down.after_full_fifo`` (exact T set by a pop of a full response
       FIFO), ``command.level_exact`` (a STATUS read with one level allowed)
     - ``host_down_cycles``, ``host_down_live``, ``exec_cycles``
   * - Errors and log
     - ``read.isolation``, ``write.isolation``, ``read.poison``,
       ``read.memory_error``, ``write.memory_error``, ``zero_fill.error``,
       ``log.type0`` to ``log.type3``, ``log.same_cycle``, ``log.lost``
     - ``errors``, ``log_order``, ``log_overflow``, ``random``
   * - QoS limits
     - ``qos.cap_measured``, ``qos.quota_reached``
     - ``commands``
   * - Cap of 0
     - ``qos.cap_zero_ready`` (the ready check back on for a capped host),
       ``qos.cap_zero_in_debt``
     - ``qos_cap_zero``
   * - Reset
     - ``reset.mid_traffic``, ``reset.first_cycle_access``,
       ``reset.half_sent_write``, ``memory.stray_r``, ``memory.stray_b``,
       ``apb.held`` (an APB access held by PREADY low), ``memory.r_held`` and
       ``memory.b_held`` (a stray R or B held by RREADY or BREADY low)
     - ``reset``, ``reset_queued``, ``reset_first_cycle``, ``stray_response``,
       ``reset_apb_write``, ``reset_apb_cmd``, ``reset_late_response``,
       ``reset_first_held``
   * - Fabric-manager churn
     - ``churn.link_drop``, ``churn.vacate`` (every holding of a host
       released before SET_WINDOW), with the command and fence points above
     - ``churn``
   * - Load levels
     - ``level.0`` to ``level.3``, and ``level.bound_exact`` where the bounds
       leave one level
     - the tests of the load-level check

Command points
~~~~~~~~~~~~~~

The command points take every status of the opcode's row of the command
table, with the opcode in lower-case hexadecimal as the scoreboard prints it.
The completion status ZERO_FAIL is counted as ``release.zero_fail``.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Statuses
   * - 0x00, 0x0d, 0xff
     - BAD_OPCODE
   * - 0x01, 0x02
     - BAD_ARG, NOT_EMPTY, OK
   * - 0x03
     - BAD_ARG, BUSY, NOT_EMPTY, OK
   * - 0x04
     - BAD_ARG, BUSY, ALREADY, NOT_FREE, OK
   * - 0x05
     - BAD_ARG, BUSY, ALREADY, NOT_OWNED, OK
   * - 0x06
     - BAD_ARG, BUSY, NOT_MAPPED, HAS_SHARERS, OK
   * - 0x07
     - BAD_ARG, BUSY, OK
   * - 0x08, 0x09
     - BAD_ARG, OK
   * - 0x0a
     - BAD_ARG, ALREADY, OK
   * - 0x0b
     - BAD_ARG, BUSY, ALREADY, OK
   * - 0x0c
     - LOG_EMPTY, OK

Deliberate test bugs
--------------------

``make mutants`` shows that the tests catch faults in the RTL. Each row of
``dv/tests/cases/mutants.tsv`` whose unit is listed in
``dv/tests/cases/mutants_enabled.txt`` plants one fault in a copy of ``rtl/``
and runs the test that the row names. That test must pass on the unchanged
RTL. A row is killed when its test fails, and a row that survives fails the
target unless it is waived.

A waiver is listed in ``dv/tests/cases/mutants_waived.txt`` with its reason,
and at most two rows may be waived. A fault is waived only when the block's
neighbors cannot observe it. Row m15 lets the management block drive a
register's value on PRDATA outside a completed read (the access phase of a
read with PREADY high), where an APB master does not sample it. Its waiver rests on an eqy proof that the block
with the fault is equivalent to the unchanged block as a master samples it.
``make eqy`` runs that proof outside CI and fails unless every partition is
proved (see Colima-PMC formal verification, Equivalence proofs of waived test
bugs). ``make mutants`` does not run the proof. Row m06 rests on an argument
only, because the rule that hides its fault (SET_CHANNEL is accepted only with
no extent mapped) lies in management, outside the host lists that an
equivalence proof of the unit would hold.

Limits of the checks
--------------------

The load level in RUSER and BUSER is checked exactly only in ``commands``,
where the thresholds make the level known (0, 1 and 3), and is checked to be 0
for every request answered without memory access. Elsewhere it is only bounded,
because the testbench cannot see the lines queued at a port or the cycle of
admission. Under full load the bounds are wide (often levels 1 to 3 with the
reset thresholds), and they are tight when the block is idle or lightly loaded.
The bounds run only in tests whose maps do not change under traffic, because
the upper count takes the port of each line from the entries possible at its
host handshake. Log
timestamps of memory events are checked within 64 cycles of the response at
memory, because the interface specification gives no figure. A memory write
answered with an error is still performed by the DRAM model. A DRAM model is
reset with the block. On the first edge of the reset it takes that edge's
handshakes and then drops every transfer it holds without a response, half-sent
writes included, while a write whose AW and W had both arrived stays performed.
In ``reset_late_response`` it keeps its oldest read and write and answers them
as responses with no outstanding line.

The testbench computes the cycle T in which the executor takes each command
from the executor timing of the interface specification. The lower bound is the
latest of the cycle after the CMD write, the earliest cycle in which the
command ahead leaves the executor, the cycle after the pop that leaves the
response FIFO room, and the release of reset. It takes no finished operation.

The upper bound takes the latest cycle in which the command ahead leaves, the
cycle after the pop that leaves room and the cycle in which INIT_DONE was read,
and adds the cycles of every finished operation that may be taken ahead of the
command (6 for a release, 3 for HOST_DOWN). The testbench sees a finished
operation only when its completion record is read, so an operation counts
unless its record was read six cycles or more before the command's earliest
T. Two upper bounds are computed. One adds at each command the finished
operations that may still be taken ahead of it. The other adds them once to the
takes without them, because work put in ahead delays each later take by at
most its own cycles. It starts from the upper bound of the last command read,
less the finished operations that bound counted and that may still be taken,
so each operation is counted once. The smaller of the two is taken, and a command keeps the
smallest upper bound it has had.

A command whose response has not been read yet takes the cycles of every
status it may get, except a HOST_DOWN of a host that is up, which can only be
answered OK. The window state that sets the cycles of SET_WINDOW changes only
when a SET_WINDOW is read as OK. Until then a SET_WINDOW queued ahead of
another for the same host may or may not change its window, so the later one
counts each window at the dearest ways that the state and the SET_WINDOWs
queued ahead give it.

The bounds close in as responses and records are read. With no operation
pending and every response ahead read, T is exact, and so is the stop.

Memory reads of one line with equal data cannot be told apart, so a read
dropped by HOST_DOWN is matched to memory reads only once no pending host read
can claim a memory read of its lines. Its lines may then take memory reads
issued after its AR handshake and completed at memory before the completion
record was read, through one forward map entry that its lookup may have seen
before the response was read, and not after the release that ended that entry.
A piece is admitted whole, so each piece of the read takes one memory read on
every line or none. Accesses to a line are issued in admission order, so the
memory read of a dropped line must also come before those of its host's later
reads of the line and before every access of a request accepted at a host port
more than three cycles after the stop (the latest cycle S can be, or the cycle
a sign of the stop was seen if earlier), because the last line of a stopped
host is admitted by cycle S + 3. Dropped reads take their memory
reads in completion order and, within a host, in AR order. A memory read that
an answered host read took by its data is handed to a dropped line when that
host read can take another unclaimed read of the same write version instead.
The hand-back goes one step only. When two later reads of other hosts have
taken the dropped line's memory read and then each other's, and the
completion record is read before the second one's memory read completes, the
dropped line is left with none and the test fails on a design that meets the
specification, as ``host_down_tail_prompt`` shows.
A memory read that no host read and no dropped read can claim fails the test at
once, and a dropped read still waiting at the end fails it too. Three cases
remain open. Spurious reads on every line of a piece that was never admitted,
issued and completed within those bounds and ahead of every later access to
those lines, are taken as the piece's own. The memory read of a dropped line is
not checked to follow those of its host's earlier answered reads of the line.
The pieces of a dropped write are not checked to reach memory whole.

Where the interface specification leaves the outcome open, the model allows
each outcome: a burst that is both illegal and outside a window may be answered
SLVERR or DECERR, and SET_WINDOW or SET_QOS for a host with an operation
pending may return BUSY. The fairness, bandwidth and release targets are
measured by their own tests. ``fairness_64`` and ``fairness_256`` send every
host's lines to memory port 0 and measure the fairness target on one port, and
``fairness_ports_64`` and ``fairness_ports_256`` measure it with every port in
use.

The interface specification gives no tolerance for a weighted share other than
the 5% of the fairness target, and none for the zero-fill share, so
``qos_weights``, ``qos_weight_ports``, ``qos_weight_reads``,
``qos_weight_writes``, ``qos_weight_rready`` and ``qos_zero_share`` apply those
5%. Deficit round-robin gives a host its weight only while a round's lines,
four times its weight, wait for it at the port. With 64 lines outstanding, a
host whose lines go to random ports runs dry at one port from time to time and
loses turns there, so the last three tests send each host's lines to the ports
in turn and keep the weights in the large build's every-port case at 1 and 2.
``scripts/qos_share_model.py`` models the admission arbitration under these
loads, with every line returned a fixed number of cycles after its grant and no
arbitration on the way back.
Run with its defaults (three seeds, 7 cycles to the port queue, 20 at memory
and 4 back), it puts every share of the three tests within 1.3% of its
weighted share, against up to 16.5% with random ports, and the two small-build
read cases of ``qos_weight_ports``, which use random ports, at 6.3% and 7.9%. The 90% RREADY bound of
``qos_weight_rready`` is the testbench's own. It rests on the 64-line reorder
buffer, which holds several rounds of the slow host's lines. It
gives no cycle in which a completed line's quota entry returns. The quota tests
allow six cycles from the R at memory to the next AR, which are the four cycles
of an unloaded read's return to the host port, a cycle for the arbiter to see
the freed entry and the cycle from the grant to AR valid. A completion record
is pushed only for an operation that started, so the model allows only OK for a
HOST_DOWN or RELEASE_EXTENT whose completion record was read before its
response was settled.
