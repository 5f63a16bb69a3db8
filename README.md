# Colima-PMC

Colima-PMC is a pooled-memory controller. It lends up to 4 TiB of DRAM to as
many as 16 hosts through 16 AXI4 host ports and 8 AXI4 memory ports, each 512
bits wide, with 512 lines in flight. Every host sees its memory through its own
windows and extent map, so hosts are isolated by extent, and capacity moves
between hosts while traffic runs. A management processor drives the block
through a 32-bit APB mailbox.

```
             host 0 .. host 15 (AXI4 slave, 52-bit address, 512-bit data)
                |        |                                   |
        +-------v--------v-----------------------------------v-------+
        | host port: burst check, window decode, interleave removal,  |
        | request tags, ID order, reorder and write buffers,          |
        | one ingress queue per memory port                           |
        +-----+-------------------+------------------------------^----+
              | lookup            | head pieces                  | read lines
        +-----v------+      +-----v----------------+    +--------+--------+
        | extent map |      | QoS: deficit round-  |    | return crossbar |
        | forward    |      | robin per port,      |    | and write-data  |
        | maps,      |      | token buckets,       |    | pull network    |
        | ownership  |      | quotas, load level   |    +--------^--------+
        +-----^------+      +-----+----------------+             |
              |                   | admitted lines               |
        +-----+------+      +-----v------------------------------+--------+
        | management |      | memory port: tracker with same-line hazard |
        | APB, queue,|<---->| check, AXI4 master, read buffer            |
        | log, irq   |      +-----+------------------------------+--------+
        +-----^------+            |                              |
              |             +-----v-------+                      |
        APB mailbox         | maintenance |     memory 0 .. memory 7
                            | fence, zero |     (AXI4 master, one line
                            | fill        |      per transaction)
                            +-------------+
```

## Features

- Two builds from one RTL source, set by the parameters of `clm_pmc`: 16
  hosts, 8 memory ports and a 42-bit device address, or 4 hosts, 2 memory
  ports and a 38-bit device address.
- INCR and WRAP bursts with narrow and unaligned beats up to 256 bytes and five
  lines. FIXED and oversize bursts are answered SLVERR, exclusive accesses
  OKAY. ARREADY and AWREADY come from two-entry input registers, so no path
  runs from a host's AR or AW payload to its ready outputs.
- Eight windows per host with 1, 2, 3, 4, 6, 8, 12 or 16-way interleave removal
  at 256 B to 16 KiB granules. The divide by 3 takes two pipeline stages.
- Per-host forward maps and a device ownership table in one-port RAMs, read in
  two pipelined cycles. Map updates take a cycle only from the host they touch.
- Channel interleave over 1, 2, 4 or 8 memory ports at 256 B to 4 KiB
  granules with an optional XOR fold. Bursts that cross a port boundary are
  split and reassembled in order.
- 64-entry tracker per memory port with a same-line hazard check, so accesses
  to a line reach memory in admission order.
- Deficit round-robin per memory port, per-host token-bucket caps and tracker
  quotas, and a 2-bit load level in RUSER and BUSER.
- RELEASE_EXTENT with an epoch fence and zero-fill at a programmed share of
  port bandwidth. HOST_DOWN stops a host at once and frees its trackers.
- APB mailbox with a command queue, status and completion FIFOs, interrupts and
  a 64-entry error log. A DRAM response with no outstanding line is dropped and
  logged.

The specification is [doc/interface.rst](doc/interface.rst). The register
header for software is [sw/clm_pmc_regs.h](sw/clm_pmc_regs.h).

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL, file list `rtl/clm_pmc.f`, Verilator waivers `rtl/clm_lint.vlt` |
| `dv/unit/` | unit testbenches and the concurrent twins of the formal properties |
| `dv/tb/` | top-level testbench and reference model |
| `dv/tests/cases/` | test lists, coverage exclusions and the table of deliberate test bugs |
| `formal/` | SymbiYosys proofs and the eqy equivalence proofs of waived test bugs |
| `model/` | Murphi protocol models |
| `syn/` | flow configuration, constraints, synthesis RAM wrappers and gate-level checks |
| `scripts/` | test runner, coverage and layout reports, test-bug runner |
| `doc/` | specification, design review, test plan, formal proofs, protocol models, synthesis, layout |
| `sw/` | register header |

## Running

The test command, which CI runs through `.ci/run`, is

```
make lint test elab coverage formal mutants
```

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds | yes |
| `make test` | unit testbenches and top-level tests listed in `dv/tests/cases`, built with coverage | yes |
| `make elab` | Yosys reads both builds and fails on a latch, loop, undriven or multiply driven net, on a path from a host's AR, AW or W payload to ARREADY or AWREADY, or on a path from a unit input to the handshake outputs listed in `scripts/unit_paths.tcl` | yes |
| `make coverage` | merges the coverage of `make test` and checks lines, branches and the test plan's cover points | yes |
| `make formal` | SymbiYosys proofs listed in [doc/formal.rst](doc/formal.rst) | yes |
| `make mutants` | runs the 30 deliberate test bugs of `dv/tests/cases/mutants.tsv` against their tests | yes |
| `make regress` | the `churn` test on 20 seeds in each build | no |
| `make formal-deep` | longer proofs in `formal/deep/` (tracker induction at 6 entries, 64 entries bounded to depth 12) | no |
| `make eqy` | the eqy proofs behind the waivers of deliberate test bugs | no |
| `make model` | Murphi protocol models (needs the Debian package rumur) | no |
| `make synth` | synthesis and timing of both builds, see [doc/synthesis.rst](doc/synthesis.rst) | no |
| `make gates` | reset from X, cell functions, equivalence of the expanded netlist and the smoke test on the small build's netlist | no |
| `make pnr` | layout unit by unit, see [doc/layout.rst](doc/layout.rst) | no |

The CI tools are Verilator 5.052 with `verilator_coverage`, slang, Yosys with
read_slang, SymbiYosys with bitwuzla and ABC (`yosys-abc`), and Verible.
`make synth`, `make gates` and `make pnr` need the OpenROAD flow scripts
(`FLOW_HOME`) with the ASAP7 platform, `make gates` needs Icarus Verilog and
Yosys with `yosys-abc`, and `make eqy` needs eqy.

## Results

The figures below come from one `.ci/run` on a clean clone of commit e94f1ec,
seed 1 unless the row says otherwise, both builds, on the 8-core build
machine, which took 1,324 s while a proof job of another copy ran beside it.

| Target | Requirement | Large build | Small build | Test |
|---|---|---|---|---|
| Memory-port data cycles, random 64-byte reads, fixed 40-cycle latency | at least 90% on every port | 94.53% (lowest port) | 98.56% (lowest port) | `mem_util` |
| Memory-port admission, random 64-byte reads and writes, half each | at least 90% on every port | 98.48% (lowest port) | 99.78% (lowest port) | `mem_util_mixed` |
| Fairness, one host at four times its share in 64-byte reads, every memory port in use, 100,000 cycles | every host within 5% | 1.19% | 0.61% | `fairness_ports_64` |
| Fairness, the heavy host in 256-byte reads, every memory port in use | every host within 5% | 23.60% short (missed) | 4.79% short on seed 3 | `fairness_ports_256` |
| Fairness as above with every host's traffic on memory port 0 (not the target's setting) | none stated | 0.01% and 0.03% | 0.00% and 0.01% | `fairness_64`, `fairness_256` |
| Weighted shares, hosts 0 to 3 at 2:1:1:1 on two memory ports, random ports, reads and then writes | each within 5% of its weighted share | host 0 39.1% to 39.3% of each port; host 12 of every host at weight 1 3.98% of port 0 against at least 4.32% (missed) | host 0 39.1% to 39.3% of each port, every share within the band | `qos_weight_ports` |
| Weighted shares of reads with every memory port in use, lines sent to the ports in turn | each within 5% of its weighted share | worst 1.08% from its share | worst 0.05% | `qos_weight_reads` |
| Weighted shares of writes, and of reads with hosts slowed by RREADY | each within 5% of its weighted share | worst 0.45% and 0.48% | worst 0.05% and 0.20% | `qos_weight_writes`, `qos_weight_rready` |
| Unloaded read, host port to memory port | at most 8 cycles | 8 | 8 | `latency` |
| Unloaded read, memory port to host port | at most 4 cycles | 4 | 4 | `latency` |
| Unloaded write, host AW to memory AW, and memory to B | none stated | 11 and 3 | 11 and 3 | `latency` |
| 64 KiB release under full load, every port in use | within 3,000 cycles, others keep 80% | 1,022 cycles, 78.0% (missed) | 1,689 cycles, 83.7% | `release_load` |
| 64 KiB release under full load, one memory port in use, zero-fill share 48/256 | within 3,000 cycles, others keep 80% | not run | 2,808 cycles, 80.4% | `release_load_one_port` |
| Reads a host can have outstanding with RREADY low | 66 single-line, 18 four-line (specification) | 66 and 18 | 66 and 18 | `read_capacity` |

`make test` runs 153 rows (21 unit testbenches, 132 top-level runs). 148
pass and five fail as listed known issues: both rows of
`host_down_tail_prompt`, and the large rows of `fairness_ports_256`,
`qos_weight_ports` and `release_load`.

| Check | Target | Result | Target name |
|---|---|---|---|
| Line coverage of `rtl/`, unit and top-level tests of both builds | 90% | 1,368 of 1,368 points (100%) | `make coverage` |
| Branch coverage of `rtl/` | 90% | 760 of 762 points (99.7%) | `make coverage` |
| Test plan cover points | every point hit | 159 of 159 | `make coverage` |
| Formal proofs | every task passes | 23 of 23 tasks | `make formal` |
| Deliberate test bugs | every enabled row killed, at most two waived | 28 killed, 2 survivors waived (m06, m15) | `make mutants` |
| No latch, loop, undriven or multiply driven net, and no path from a unit input to the pull, lookup, operation, done and return grant outputs | none | none in either build | `make elab` |

Coverage counts the RTL under `rtl/` only. Assertions and other code under
`ifndef SYNTHESIS` are left out, and so is the one branch arm listed with its
reason in `dv/tests/cases/coverage_exclusions.txt`. Verilator 5.052 gives no
count to the taken arm of an `if` whose body is a `return`, so
`scripts/coverage.py` leaves out those five arms and names each one in its
report. Every unit is at or above 90% of lines and of branches. The two arms
not taken are the return crossbar's deficit floor, which a port reaches only
after 2,048 charges of one host without a refill, and one arm in the error
log (`rtl/clm_mgmt_log.sv` line 171).

Both builds met 320 MHz at the slow corner, with no failing endpoint. The
small build (`make synth-small`, commit 1d948d1) has 677,972 cells and 282.6
ps of slack under the layout's port delays, 825.2 ps between registers. The
large build (`make synth-large`, commit 9472c2b) has 3,902,955 cells and 235.9
ps, and its host port, synthesized alone, 173,790 cells and 1,193.0 ps inside
the unit. That run was stopped before it timed the paths between registers,
which had 608.5 ps at commit 972ff86. Against the per-unit port budgets of the
layout, QoS keeps 180.4 ps, the memory port 208.1 ps, and the host port's read
and write paths 225.0 ps and 528.9 ps (`make synth-unit`, commits eb3c8db,
7f3ea14 and e771cd4). The large build has not been synthesized whole since
commit 9472c2b, and its RTL has changed since in the host port's request
lists, request stage, fence counts and read path, the zero-fill walkers, the pull network,
the memory port's write and return paths, the return crossbar, the extent map
and management. Each changed unit was synthesized alone with `make
synth-unit` with no failing endpoint, management (large build, commit
9b82e7f) with 114,226 cells and 196.4 ps, except the latest return crossbar,
request lists and request stage, which were synthesized only within their
layout runs (`make pnr-<unit>`, commits ca82d8b, cb933f9 and 00c0b44).
Details are in [Colima-PMC synthesis and timing](doc/synthesis.rst).

`make gates` passed on the small build's netlist of commit 1d948d1 (677,972
cells): the netlist leaves reset from X with every control output known
(Icarus with the platform's cell models), the cell models match the
libraries, the copy with every cell written as its function is equivalent to
the netlist (54 of 54 modules, ABC `dsec` or `cec`), and the `smoke` test
passes on that copy (2,589 cycles).

Layout (`make pnr-<unit>`, ASAP7, 3,125 ps, slow and fast corners) runs unit
by unit from one configuration and one SDC, as
[Colima-PMC layout](doc/layout.rst) explains. Every port delay is taken from
the clock pin of one of the unit's own registers, inputs have a minimum delay
of 30 ps, every input is driven by a BUFx4 and every output carries 10 fF for
the top-level wire, and feedthrough paths are timed on a virtual clock. The
return path's inner steps have shares of their own, so that each of its paths
across three units adds up to one period. The table gives the units laid out
under these constraints, each from a copy of the commit named whose RTL of
that unit, and whose constraints for it, are those on main. The return path's
figures are those of `make pnr-retime-clm_mem_port_ret` under the current
constraints (commit 4ccf031). Slack in ps:

| Unit | Size | Laid out at | Cells | Setup WC / BC | Hold WC / BC | DRC, unrouted | Result |
|---|---|---|---|---|---|---|---|
| `clm_maint` | large build | 1a0fbeb | 13,108 | 250.7 / 770.0 | 48.6 / 25.3 | 0, 0 | pass |
| `clm_qos` | 16 hosts, 2 memory ports | 1cb27e2 | 42,953 | 19.5 / 650.1 | 45.7 / 27.2 | 0, 0 | pass |
| `clm_mgmt` | small build | 25ed21e | 43,627 | 34.1 / 632.2 | 56.6 / 5.1 | 0, 0 | pass |
| `clm_ret_xbar` | small build | ca82d8b | 10,161 | 24.0 / 125.2 | 63.7 / 27.9 | 0, 0 | pass |
| `clm_pull_net` | small build | 1a0fbeb | 15,472 | 829.6 / 1,057.4 | 79.5 / 20.0 | 0, 0 | pass |
| `clm_extent_map` | large build | 25ed21e | 4,155 | 497.6 / 833.7 | 85.4 / 26.7 | 0, 0 | pass |
| `clm_tracker` | `NUM_HOSTS` 16 | 25ed21e | 30,249 | 48.9 / 618.3 | 60.7 / 23.5 | 0, 0 | pass |
| `clm_mem_port_wr` | `DEV_AW` 42 | 25ed21e | 15,785 | 359.5 / 810.0 | 63.4 / 26.6 | 0, 0 | pass |
| `clm_mem_port_ret` | `NUM_HOSTS` 16 | aadb16c | 11,910 | 56.5 / 87.7 | 69.4 / 17.7 | 0, 0 | pass |
| `clm_host_rd` | large build | 25ed21e | 36,508 | 43.5 / 620.4 | 79.5 / 17.8 | 0, 0 | pass |
| `clm_host_wr` | `NUM_PORTS` 8 | 25ed21e | 39,364 | 275.5 / 778.8 | 59.9 / 12.3 | 0, 0 | pass |
| `clm_host_order` | large build | 1cb27e2 | 6,105 | 239.4 / 713.5 | 95.4 / 23.4 | 0, 0 | pass |
| `clm_host_req` | large build | 00c0b44 | 10,497 | 30.9 / 639.1 | 53.2 / 25.3 | 0, 0 | pass |
| `clm_host_decode` | `FMAP_ENTRIES` 2048 | 1cb27e2 | 8,409 | 39.8 / 672.3 | 63.2 / 21.8 | 0, 0 | pass |
| `clm_host_lists` | `NUM_PORTS` 2, `DEV_AW` 42 | cb933f9 | 27,222 | 25.0 / 622.2 | 38.4 / 13.4 | 0, 0 | pass |

Every unit passes. The top level, the wiring between the units, is not laid out.

## Known issues

| Item | Reason |
|---|---|
| Reference register for port delays | Port delays follow the first register by name, so a unit is timed off by that register's skew against its other registers, measured after clock tree synthesis in earlier layouts at up to 32 ps (`clm_mem_port_ret`) and 34 ps (`clm_extent_map`) from the median and under 8 ps in five other units. It was not measured again in the current layouts. |
| Thin margins in the release tests | The small build's `release_load_one_port` keeps 80.4% of a host's bandwidth, against the 80% target. |
| Smoke test not on the netlist as written | Icarus cannot compile the class testbench and Verilator's time on the platform's cell models grows faster than the cell count, so the smoke test runs on a copy with every cell written as its function, proved equivalent to the netlist module by module with every flop starting at 0. |
| Full-size proofs | The tracker (4 entries, 6 in `make formal-deep`), the ID order (8 tags), the port arbiter (4 hosts) and the return crossbar (4 hosts, 2 ports) are proved by induction, and at full size only bounded (depths 8 or 12, 7, 6 and 4), because tracker induction at 8 entries was undecided after 40 minutes with yices and 55 with boolector, arbiter induction at 8 hosts did not finish in 15 minutes, and crossbar induction at 16 hosts and 8 ports did not finish in 15 minutes at depth 4. See [Colima-PMC formal verification](doc/formal.rst). |
| Waived test bug m15 | Its waiver rests on the eqy proof `formal/eqy/m15_mgmt_apb.eqy`, which only `make eqy` runs, outside CI. At commit 14e69bc it proved 1,302 of 1,302 partitions in 187 s. |
| Allocation path not signed off | The layout budget gives a unit's input-to-output path 1,250 ps on the premise that both neighbors register the ports at its ends, but the QoS allocation still enters the memory port's tracker hazard check, entry state and AR register before a register. In synthesis of the whole large build (commit 972ff86, no wire delay) the path from a queue head through QoS to the tracker's issue state used 2,516.5 ps, so with the budget's two top-level wires it needs 3,766.5 ps against the 3,125 ps period. Neither the unit layouts nor a top-level run cover it. The return path is signed off by the shares in [Colima-PMC layout](doc/layout.rst), and the admission and zero-fill grant, the pull and return grants and the lookup, operation, done and busy handshakes start and end at registers. |
| Return crossbar progress not proved | Each port's return rounds are weighted, so a host's wait depends on its deficit. The bounds on a return round and on a wait are run only as assertions in `clm_ret_xbar_props_tb` and the top-level tests. `formal/clm_ret_xbar.sby` proves the grants against its reference, but its small task failed induction on the round bound at depth 34, so the progress properties are removed from both tasks. See [Colima-PMC formal verification](doc/formal.rst). |
| Weighted shares with lines at random ports | Deficit round-robin gives a host no turn at a port while it has nothing queued there. A host whose 64 outstanding lines go to random ports can have them all queued at one port for thousands of cycles, and then loses its turns at the other. In the large build's `qos_weight_ports`, host 12 at weight 1 of every host takes 3.98% of port 0's reads against at least 4.32%, and its queue at port 0 was empty on 1,710 of 2,500 cycles in a probe of that case. Two trial copies of the port arbiter that kept up to two or eight rounds of credit for a host with nothing queued gave 3.98% and 4.02%. |
| Release bandwidth on seed 1 of the large build | `release_load` (large, seed 1) leaves host 14 78.0% of its bandwidth during the release against 80%. Its lines at random ports leave it with nothing queued at several ports for much of the release. It was the lowest host before the return rounds were weighted too, at 81.2%. Seeds 2 to 5, run through `scripts/run_tests.sh` with rows added for them, give 83.2% to 88.2% for the lowest host, and the previous RTL 81.3% to 89.7%. |
| Figures below the earlier results | With the weighted return rounds, four front pieces and the slot move, `make test` gives some figures below those of the RTL before them, all within their targets but the large `release_load` row above: `mem_util_mixed` large 98.48% against 98.50%, `fairness_ports_64` 1.19% and 0.61% from the share against 1.08% and 0.44%, and `release_load` small 83.7% against 84.9%. |
| Pipeline model at two requests a host | A third request of host 0 takes `model/clm_pipe.m` past the five-minute limit of `make model`, so each host issues two. Host 0 then never fills its map read, check and link stages at once, and the tracker is full only in the sharer start state. See [Protocol models](doc/models.rst). |
| Fairness target with every memory port in use | A host in 256-byte reads at four times its share falls 25% to 30% short of it in the large build, depending on the traffic and the alignment of its bursts, and 4.79% short in the small build on seed 3, where the RTL before the weighted return rounds missed with 5.09% (`fairness_ports_256` measures one pattern of each). Its 64 reorder lines carry only about 0.33 to 0.37 lines a cycle at the round trip it sees under that load. With 64-byte reads the target holds (`fairness_ports_64`). |
| A block reset relies on the DRAM controllers | The controllers must be reset with the block, because a late response from one that kept running is dropped and logged while its ID holds no line of that kind, but is taken undetected as the new line's once the ID carries one after initialization. |
| HOST_DOWN waits on the response FIFO | HOST_DOWN stops the port two cycles after the executor takes it, but the executor takes no command while the response FIFO is full and takes queued commands and finished operations first, so the stop has no bound while software leaves that FIFO full, and behind seven queued commands it can take about 1,000 cycles (an estimate from the executor's cycle table, not simulated). HOST_DOWN has no path of its own past the queue. |
| Scoreboard limits after HOST_DOWN | The testbench knows the cycle of the stop exactly only when every response ahead of the HOST_DOWN has been read and every operation that may finish ahead of it has had its completion record read. Otherwise it bounds the stop, and between the bounds it passes an R, B or ready that follows the usual rules. The admission of a stopped host's last line by cycle S + 3 is not seen at the ports, and is used only to order the memory reads of dropped reads. `host_down_tail` fails when that tail is shortened to 0 or 2 cycles as a deliberate test bug in a copy. A memory read taken by an answered read is handed back to a dropped line one step only, so `host_down_tail_prompt`, which reads the completion record at once, fails on the scoreboard in both builds and is listed as known. Each piece of a dropped read must take a memory read on every line or none, but the pieces of a dropped write are not checked to reach memory whole. Spurious memory reads on every line of a dropped piece that was never admitted are taken as the piece's own while they come ahead of every later access to those lines, and a dropped line's memory read is not checked to follow its host's earlier answered reads of that line. |
| Detailed routing memory | The detailed router holds every worker of a batch until the batch ends, so its memory grows with the die's tile count and with the violations left to repair: management peaked at 14.5 GB, the host port's write path at 13.3 GB and its read path at 12.8 GB. On the build machine's 23 GB only two such runs fit beside the tests. The write path's first detailed route was killed by the kernel for memory while four ran, and was run again from the same global-route database. |
| CI time | The last `.ci/run` took 1,324 s (22 minutes) on a build machine shared with a proof job, within the half-hour aim. Lint, test and elab were not timed apart from the rest, so whether they meet their ten-minute aim is not known. |
| Scripts longer than a few short files | The timing, coverage, test-bug, test and layout report scripts (`syn/sta.tcl`, `scripts/coverage.py`, `scripts/mutants.py`, `scripts/run_tests.sh` and `scripts/pnr_report.py`) come to 1,153 lines, most of them checks that fail on a missing file, section or line. |
| Port arbiter proof near its time-out | With the ranked arbiter (commit eb3c8db) the large task of `formal/clm_port_arb.sby` took 892 s in smtbmc with bitwuzla on a loaded machine, against the 900 s limit of `formal/run.sh`. It now runs in ABC (`abc dc2; bmc3`) at the same depth, which needs about 30% less CPU, and took 555 s (115 s CPU) under `nice -n 10` on a machine loaded by layouts, where bitwuzla took 664 s, so a more loaded machine can still reach the limit. See [Colima-PMC formal verification](doc/formal.rst). |

Release 1.0 is not marked. A release meets the stated clock and passes `make
synth`, and the allocation path from QoS into the tracker is not signed off,
and the large build has not been synthesized whole at the current RTL.
