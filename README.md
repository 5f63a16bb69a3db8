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
| `make formal-deep` | longer proofs in `formal/deep/` (tracker induction at 6 entries, 64 entries bounded to depth 12) | no |
| `make eqy` | the eqy proofs behind the waivers of deliberate test bugs | no |
| `make model` | Murphi protocol models (needs the Debian package rumur) | no |
| `make synth` | synthesis and timing of both builds, see [doc/synthesis.rst](doc/synthesis.rst) | no |
| `make gates` | reset from X, cell functions, equivalence of the expanded netlist and the smoke test on the small build's netlist | no |
| `make pnr` | layout unit by unit, see [doc/layout.rst](doc/layout.rst) | no |

The CI tools are Verilator 5.052 with `verilator_coverage`, slang, Yosys with
read_slang, SymbiYosys with bitwuzla, and Verible. `make synth`, `make gates`
and `make pnr` need the OpenROAD flow scripts (`FLOW_HOME`) with the ASAP7
platform, `make gates` needs Icarus Verilog and Yosys with `yosys-abc`, and
`make eqy` needs eqy.

## Results

The figures below come from `make test`, `make coverage` and the other CI
targets in one `.ci/run` on a clean clone of commit de79cd7, seed 1, both
builds. Later commits change documents and the layout configuration, and
compute the quota limit table in one package function (commit 6ab24f8), after
which `make lint`, `make elab`, the port arbiter's unit tests, its proof and
test-bug rows, and `smoke`, `quota_min`, `fairness_64` and `release_capped`
were run again and passed. The port arbiters then prepare their quota fit a
cycle ahead (commit 9ab7fb0). After that change `make lint`, `make elab`, the
port arbiter's unit tests and both tasks of its proof passed, its eight
test-bug rows were killed, and `smoke`, `latency`, `random`, `release_capped`, `quota_min`, `mem_util`,
`mem_util_mixed`, `fairness_64`, `fairness_256`, `release_load` (both builds)
and `release_load_one_port` (small build) passed, with the figures in the
table below unchanged.

| Target | Requirement | Large build | Small build | Test |
|---|---|---|---|---|
| Memory-port data cycles, random 64-byte reads, fixed 40-cycle latency | at least 90% on every port | 94.42% (lowest port) | 98.47% (lowest port) | `mem_util` |
| Memory-port admission, random 64-byte reads and writes, half each | at least 90% on every port | 98.53% (lowest port), R 48.9% to 50.2%, W 48.9% to 51.0% | 99.78% (lowest port), R 49.6% and 50.5%, W 49.6% and 50.3% | `mem_util_mixed` |
| Fairness, one host at four times its share, 64-byte reads, 100,000 cycles | every host within 5% | 0.01% | 0.00% | `fairness_64` |
| Fairness, the heavy host in 256-byte bursts | every host within 5% | 0.03% | 0.01% | `fairness_256` |
| Unloaded read, host port to memory port | at most 8 cycles | 8 | 8 | `latency` |
| Unloaded read, memory port to host port | at most 4 cycles | 4 | 4 | `latency` |
| Unloaded write, host AW to memory AW, and memory to B | none stated | 10 and 3 | 10 and 3 | `latency` |
| 64 KiB release under full load, every port in use | within 3,000 cycles, others keep 80% | 979 cycles, 80.3% | 1,688 cycles, 85.0% | `release_load` |
| 64 KiB release under full load, one memory port in use, zero-fill share 51/256 | within 3,000 cycles, others keep 80% | not run | 2,918 cycles, 82.4% | `release_load_one_port` |
| Reads a host can have outstanding with RREADY low | 66 single-line, 18 four-line (specification) | 66 and 18 | 66 and 18 | `read_capacity` |

After the host port's channel register reset (commit 5716978), its
shallower slot release and read data outputs (commit e771cd4) and the
`host_down_live` fix below, `make lint`, `make elab`, the unit rows
`clm_host_port`, `clm_host_order` and `clm_host_order_props`, the host
port's test-bug rows, and `latency`, `read_capacity`, `mem_util`,
`mem_util_mixed`, `bursts`, `same_id`, `random`, `smoke`, `port_stall`,
`host_down_live` and `release_load` in both builds and
`release_load_one_port` in the small build were run again and passed, seed 1.
They gave a lowest port of 94.50% (large) and 98.51% (small) in `mem_util`,
98.52% and 99.78% admission in `mem_util_mixed`, 983 cycles with 81.2% kept
(large) and 1,675 cycles with 84.9% (small) in `release_load`, 2,918 cycles
with 82.4% in `release_load_one_port`, 66 and 18 reads in `read_capacity` and
8 and 4 cycles in `latency`. `host_down_live` now drops the host's link after
HOST_DOWN completes and before HOST_UP, so that the AW and W the testbench
host still showed are not taken by the restarted port, and stalls the last
memory port 100 cycles before the response fifo drains, so that the
completion cannot be read before the response. Before that change the test
failed on some seeds at commit 0de7e0e (11 and 14 in the large build, 12 in
the small build) and on seed 1 of the large build once the slot release moved
a cycle. With it, seeds 1 to 5, 11, 12 and 14 pass in both builds.

`make test` ran 107 rows (19 unit testbenches, 88 top-level runs), all
passing, with no known-issue row. `churn` passed on seeds 1 to 3 in both builds.
Outside CI, `make regress` on a clean clone of commit de79cd7 passed `churn`
on seeds 1 to 20 in both builds, in 343 s.

| Check | Target | Result | Target name |
|---|---|---|---|
| Line coverage of `rtl/`, unit and top-level tests of both builds | 90% | 1,263 of 1,263 points (100%) | `make coverage` |
| Branch coverage of `rtl/` | 90% | 651 of 653 points (99.7%) | `make coverage` |
| Test plan cover points | every point hit | 146 of 146 | `make coverage` |
| Formal proofs | every task passes | 22 of 22 tasks | `make formal` |
| Deliberate test bugs | every enabled row killed, at most two waived | 28 killed, 2 survivors waived (m06, m15) | `make mutants` |
| No latch, loop, undriven or multiply driven net | none | none in either build | `make elab` |

Coverage counts the RTL under `rtl/` only. Assertions and other code under
`ifndef SYNTHESIS` are left out, and so is the one branch arm listed with its
reason in `dv/tests/cases/coverage_exclusions.txt`. Verilator 5.052 gives no
count to the taken arm of an `if` whose body is a `return`, so
`scripts/coverage.py` leaves out those six arms (in `clm_div3`, `clm_fifo`,
`clm_host_rd` and `clm_port_arb`) and names each one in its report. Every unit
is at or above 90% of lines and of branches.

Both builds meet 320 MHz at the slow corner in synthesis, with no failing
endpoint. The small build (`make synth-small`, RTL of commit 3cbf750) has
666,267 cells, 90,030 flops and 111 macros, with 131.4 ps of slack under the
layout's port delays and 763.7 ps between registers. The large build (`make
synth-large`, commit 8cf616f) has 3,806,676 cells, 378,418 flops and 426
macros, with 276.4 ps of slack and 501.9 ps between registers. Against the per-unit port budgets of the layout,
QoS now keeps 198.7 ps, the memory port 208.1 ps, and the host port's read
and write paths 225.0 ps and 528.9 ps (`make synth-unit`, commits 9ab7fb0,
7f3ea14 and e771cd4). Details are in [doc/synthesis.rst](doc/synthesis.rst).

`make gates` on the small build's netlist of commit 0de7e0e (661,870 cells)
passed three of its four checks: the netlist leaves reset from X with every
control output known (Icarus, with the platform's cell models), its cell models
match the platform's, and the copy in which `syn/cell_models.py` writes every
cell instance out as its function is proved equivalent to the netlist module by
module with ABC's `dsec`. The `smoke` test on that copy did not finish, because
Verilator was stopped for memory on the shared build machine. The smoke test
last passed on the netlist of commit 3cbf750 (Verilator, 2,576 cycles).

Layout (`make pnr-<unit>`, ASAP7, 3,125 ps, slow and fast corners) has been
run unit by unit from one configuration and one SDC. The units past what one
flow run can hold on the build machine are taken at reduced sizes or as their
own blocks, as [doc/layout.rst](doc/layout.rst) explains. Slack is in ps.

| Unit | Size, commit | Cells | Setup WC / BC | Hold WC / BC | DRC, unrouted | Result |
|---|---|---|---|---|---|---|
| `clm_maint` | large build, 0d744c6 | 11,643 | 271.8 / 785.9 | 100.2 / 39.6 | 0, 0 | pass |
| `clm_ret_xbar` | small build, 0d744c6 | 10,307 | 325.6 / 764.5 | 56.6 / 9.5 | 0, 0 | pass |
| `clm_host_order` | large build, 711f5ae | 6,240 | 189.2 / 739.7 | 96.9 / 35.6 | 0, 0 | pass |
| `clm_host_decode` | large build, 711f5ae | 9,822 | 38.6 / 691.3 | 80.6 / 29.0 | 0, 0 | pass |
| `clm_host_req` | large build, 711f5ae | | +23.6 at WC after global routing | met after global routing | | no final figures, detailed routing stopped for time |
| `clm_host_rd` | large build, 711f5ae | | -104.7 at WC after clock tree synthesis | -123.2 | | missed after two runs, `o_slot_free` and `o_rdata` too deep behind the clock tree |
| `clm_host_wr` | large build, 711f5ae | | -2.3 at WC with no wires | | | not laid out, misses at `o_slot_free` in synthesis |
| `clm_host_lists` | large build | | | | | not laid out, 79,765 cells |
| `clm_tracker` | large build, 711f5ae | | +20.2 at WC after global routing | met after global routing | | no final figures, not detail-routed for time |
| `clm_mem_port_wr` | large build, 711f5ae | | +141.6 at WC after global routing | met after global routing | | no final figures, not detail-routed for time |
| `clm_mem_port_ret` | large build, 711f5ae | | +10.9 at WC after global routing | met after global routing | | no final figures, first run not legalized, second not detail-routed for time |
| `clm_extent_map` | large build, 046541a | | +20.1 at WC after global routing | +21.7 at BC after global routing | | no final figures, not detail-routed for time |
| `clm_qos` | 16 hosts, 2 ports, 49962f1 | | -333.1 at WC in clock tree synthesis | | | missed after two runs, `o_alloc` too deep behind the clock tree |
| `clm_mgmt` | small build, 3cbf750 | | +29.2 at WC before routing | +20.0 before routing | | missed after two runs, hold buffers not legalized or hold not met |
| `clm_pull_net` | small build, 3cbf750 | | met after global routing | met after global routing | 2,094 violations | missed after four runs, router violations next to the hold delay cells |

These runs used the constraints before commit 0de7e0e and are void. The
current constraints take every port delay from the clock pin of one of the
unit's own registers, and every unit is being laid out again under them, as
[Colima-PMC layout](doc/layout.rst) describes.

The `.ci/run` of commit de79cd7 took 1,935 s (32 minutes), with layout runs
and proofs on the same 8-core machine: lint about 1 minute, test 16, elab
4.4, coverage under 1, formal 3.6 and mutants 7.5.

## Known issues

| Item | Reason |
|---|---|
| Layout incomplete | Every unit is being laid out again under the constraints of commit 0de7e0e, which void the earlier runs, and the host port's request lists (79,765 cells) are past what one flow run holds. Details are in [Colima-PMC layout](doc/layout.rst). |
| Host port not timed whole | Every unit and block meets its budget in `make synth-unit`, but the whole host port has not been timed alone since its read path changed. |
| Thin margin in `release_load` | The large build keeps 80.3% of a host's bandwidth against the 80% target. |
| Whole-design timing not on the current RTL | The small build's timing is of commit 3cbf750 and the large build's top-level run of commit 8cf616f, both before the timing changes to QoS, the host port and the memory port. |
| Smoke test not on the netlist as written | Icarus cannot compile the class testbench and Verilator's time on the platform's cell models grows faster than the cell count, so the smoke test runs on a copy with every cell written as its function, proved equivalent to the netlist module by module with every flop starting at 0. |
| Gate-level smoke test not passed on a recent netlist | On the netlist of commit 0de7e0e `make gates` passed the reset check and the equivalence of all 53 modules, but Verilator was stopped for memory beside layout runs, so the smoke test last passed on the netlist of commit 3cbf750. |
| Full-size proofs | The tracker (4 entries, 6 in `make formal-deep`), the ID order (8 tags) and the port arbiter (4 hosts) are proved by induction, and at full size only bounded (depths 8 or 12, 7 and 6), because tracker induction at 8 entries was undecided after 40 minutes with yices and 55 with boolector, and arbiter induction at 8 hosts did not finish in 15 minutes. See [Colima-PMC formal verification](doc/formal.rst). |
| Waived test bug m15 | Its waiver rests on the eqy proof `formal/eqy/m15_mgmt_apb.eqy` (1,303 partitions proved in 129 s at commit 6d855ad, `clm_mgmt_apb` unchanged since), which only `make eqy` runs, outside CI, so a change that breaks it fails no CI target. |
| A block reset relies on the DRAM controllers | The controllers must be reset with the block, because a late response from one that kept running is dropped and logged while its ID holds no line of that kind, but is taken undetected as the new line's once the ID carries one after initialization. |
| Scoreboard limits after HOST_DOWN | The testbench cannot see the cycle in which HOST_DOWN starts, so until the command's response is read it passes any R, B or ready that follows the usual rules while no stop has been seen, and takes spurious memory reads on lines that a dropped read never reached (issued after its AR) as that piece's own. A dropped line's memory read is not ordered against its host's answered reads of that line. |
| CI time | The last `.ci/run` took 32 minutes against an aim of half an hour, and lint, test and elab 21 against their ten, on a machine shared with layout runs, most of it in the large build's testbench built with coverage. |

Release 1.0 is not marked. A release passes `make pnr`, and the layout above
is incomplete.
