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
| `make elab` | Yosys reads both builds and fails on a latch, loop, undriven or multiply driven net, or on a path from a host's AR, AW or W payload to ARREADY or AWREADY | yes |
| `make coverage` | merges the coverage of `make test` and checks lines, branches and the test plan's cover points | yes |
| `make formal` | SymbiYosys proofs listed in [doc/formal.rst](doc/formal.rst) | yes |
| `make mutants` | runs the 30 deliberate test bugs of `dv/tests/cases/mutants.tsv` against their tests | yes |
| `make regress` | the `churn` test on 20 seeds in each build | no |
| `make model` | Murphi protocol models (needs the Debian package rumur) | no |
| `make synth` | synthesis and timing of both builds, see [doc/synthesis.rst](doc/synthesis.rst) | no |
| `make gates` | reset from X and the smoke test on the small build's netlist | no |
| `make pnr` | layout unit by unit, see [doc/layout.rst](doc/layout.rst) | no |

The CI tools are Verilator 5.052 with `verilator_coverage`, slang, Yosys with
read_slang, SymbiYosys with bitwuzla, and Verible. `make synth`, `make gates`
and `make pnr` need the OpenROAD flow scripts (`FLOW_HOME`) with the ASAP7
platform, and `make gates` needs Icarus Verilog.

## Results

The figures below come from `make test`, `make coverage` and the other CI
targets in one `.ci/run` on a clean clone of commit 0d744c6, seed 1, both
builds. Later commits change documents and the layout configuration only.

| Target | Requirement | Large build | Small build | Test |
|---|---|---|---|---|
| Memory-port data cycles, random 64-byte reads, fixed 40-cycle latency | at least 90% on every port | 94.42% (lowest port) | 98.47% (lowest port) | `mem_util` |
| Memory-port admission, random 64-byte reads and writes, half each | at least 90% on every port | 98.53% (lowest port), R 48.9% to 50.1%, W 49.2% to 51.0% | 99.78% (lowest port), R 49.6% and 50.5%, W 49.6% and 50.3% | `mem_util_mixed` |
| Fairness, one host at four times its share, 64-byte reads, 100,000 cycles | every host within 5% | 0.01% | 0.00% | `fairness_64` |
| Fairness, the heavy host in 256-byte bursts | every host within 5% | 0.03% | 0.01% | `fairness_256` |
| Unloaded read, host port to memory port | at most 8 cycles | 8 | 8 | `latency` |
| Unloaded read, memory port to host port | at most 4 cycles | 4 | 4 | `latency` |
| Unloaded write, host AW to memory AW, and memory to B | none stated | 10 and 3 | 10 and 3 | `latency` |
| 64 KiB release under full load, every port in use | within 3,000 cycles, others keep 80% | 990 cycles, 80.4% | 1,684 cycles, 85.0% | `release_load` |
| 64 KiB release under full load, one memory port in use, zero-fill share 51/256 | within 3,000 cycles, others keep 80% | not run | 2,915 cycles, 82.4% | `release_load_one_port` |
| Reads a host can have outstanding with RREADY low | 66 single-line, 18 four-line (specification) | 66 and 18 | 66 and 18 | `read_capacity` |

`make test` ran 104 rows (19 unit testbenches, 85 top-level runs), all
passing, plus the one known-issue row below. `churn` passed on seeds 1 to 3 in
both builds. Outside CI, on the seeds of `make regress` run one at a time
before the final commits, it passed seeds 1 to 20 in the small build and 19
of 20 in the large build (seed 18 fails, see below).

| Check | Target | Result | Target name |
|---|---|---|---|
| Line coverage of `rtl/`, unit and top-level tests of both builds | 90% | 1,219 of 1,219 points (100%) | `make coverage` |
| Branch coverage of `rtl/` | 90% | 644 of 646 points (99.7%) | `make coverage` |
| Test plan cover points | every point hit | 146 of 146 | `make coverage` |
| Formal proofs | every task passes | 22 of 22 tasks | `make formal` |
| Deliberate test bugs | every enabled row killed, at most two waived | 28 killed, 2 survivors waived (m06, m15) | `make mutants` |
| No latch, loop, undriven or multiply driven net | none | none in either build | `make elab` |

Coverage counts the RTL under `rtl/` only. Assertions and other code under
`ifndef SYNTHESIS` are left out, and so is the one branch arm listed with its
reason in `dv/tests/cases/coverage_exclusions.txt`. Verilator 5.052 gives no
count to the taken arm of an `if` whose body is a `return`, so
`scripts/coverage.py` leaves out those five arms (in `clm_div3`, `clm_fifo`
and `clm_host_rd`) and names each one in its report. Every unit is at or above
90% of lines and of branches.

Synthesis of the small build (`make synth-small`, on the RTL of commit
67f298a, before the host port's input registers) gives 655,482 cells, 89,130
flops and 111 macros, and meets 320 MHz at the slow corner with 45.9 ps of
slack under the layout's port delays and 856.0 ps between registers. The
large build's host port alone (`make synth-large-clm_host_port`) has 173,135
cells and 1,448.4 ps of slack inside the unit. Details are in
[doc/synthesis.rst](doc/synthesis.rst).

Layout (`make pnr-<unit>`, ASAP7, 3,125 ps, slow and fast corners) has been
run unit by unit from one configuration and one SDC. The units past what one
flow run can hold on the build machine are taken at reduced sizes, as
[doc/layout.rst](doc/layout.rst) explains. Slack is in ps.

| Unit | Size | Cells | Setup WC / BC | Hold WC / BC | DRC, unrouted | Result |
|---|---|---|---|---|---|---|
| `clm_maint` | large build | 11,643 | 271.8 / 785.9 | 100.2 / 39.6 | 0, 0 | pass |
| `clm_ret_xbar` | small build | 10,307 | 325.6 / 764.5 | 56.6 / 9.5 | 0, 0 | pass |
| `clm_pull_net` | small build | | | | | detailed routing not finished |
| `clm_mgmt` | small build | | | | | missed, detailed placement failed after hold repair (1 run) |
| `clm_extent_map` | large build | | -272.1 at WC before routing | | | missed (3 runs) |
| `clm_qos` | 16 hosts, 2 ports | | -263.9 at WC after floorplan (full size) | | | missed, not laid out at the reduced size |
| `clm_mem_port` | large build | | -231.5 at WC after synthesis | | | not laid out |
| `clm_host_port` | large build | | -224.1 at WC after synthesis | | | not laid out |

The `.ci/run` of commit 0d744c6 took 2,098 s (35 minutes), with two layout
flows running on the same 8-core machine: lint about 1 minute, test 12.5,
elab 4.4, coverage under 1, formal 4.6 and mutants 12.5.

## Known issues

| Item | Reason |
|---|---|
| `churn` fails in the large build at seed 18 (listed as known in `make test`) | The scoreboard leaves the memory read of a read that HOST_DOWN dropped unclaimed when another host has a read of the same line pending. The matching of memory reads to host reads needs rework in the scoreboard. The failure has not been traced into the design, so a design fault behind it is not ruled out. |
| Large build not timed at the top level | `make synth-large` synthesized the host port, memory port and management units but was stopped before the other units and the top-level timing run. No large-build slack is known beyond the host port's inside. |
| Synthesis figures predate the host port's input registers | The small build was last synthesized on commit 67f298a. |
| Layout incomplete | Two units pass the layout flow (`clm_maint`, and `clm_ret_xbar` at the small build's sizes). The port arbiter of `clm_qos` misses setup by 263.9 ps (32 cells deep) and must be pipelined. The extent map misses setup by 272.1 ps from the forward-map read data to `o_upd_rdata`, which needs a register, and its hold buffers could not be placed. Management could not place its hold buffers. The memory port and the host port (74,336 and 173,135 cells at full size) are too large for one flow run on the build machine and already miss at the slow corner after synthesis under the layout's port budget (-231.5 and -224.1 ps). The pull network's run had not finished. See [doc/layout.rst](doc/layout.rst). |
| `make gates` fails | Its reset check passes on the small build's netlist, but Verilator had not finished building the netlist for the smoke test after 40 minutes, so the target has no smoke result and fails. |
| Full-size proofs | The tracker is proved by induction at 4 entries and the ID order at 8 tags, and at full size only bounded (depths 8 and 7). The 16-host port arbiter is bounded at depth 6, because induction at 8 hosts did not finish in 15 minutes. The fence proof does not show that a zero-fill pass writes every line of the extent. See [doc/formal.rst](doc/formal.rst). |
| Waived test bug m15 | Its waiver rests on the eqy proof `formal/eqy/m15_mgmt_apb.eqy`, which no make target runs. A rerun had finished 760 of its 5,212 partitions after 10 minutes on a loaded machine. |
| A block reset relies on the DRAM controllers | The controllers must be reset with the block. A controller that keeps running can still answer a transfer from before the reset. While its ID holds no line of that kind, the response is dropped and logged as a memory error. Once the ID carries a new line after initialization, the late response is taken as that line's and cannot be detected. |
| CI time | Lint, test and elab took about 18 minutes together in the last `.ci/run`, over their ten-minute aim, and the whole run 35 minutes against an aim of half an hour, both on a machine shared with layout runs. The large build's testbench, built with coverage, takes most of the test time. |

Release 1.0 is not marked. The layout, the large build's timing and the
netlist smoke test above are still open.
