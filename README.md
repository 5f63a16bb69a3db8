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
  OKAY.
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
  a 64-entry error log.

The specification is [doc/interface.rst](doc/interface.rst). The register
header for software is [sw/clm_pmc_regs.h](sw/clm_pmc_regs.h).

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL, file list `rtl/clm_pmc.f`, Verilator waivers `rtl/clm_lint.vlt` |
| `dv/unit/` | unit testbenches |
| `dv/tb/` | top-level testbench and reference model |
| `dv/tests/cases/` | test lists and the table of deliberate test bugs |
| `doc/` | specification, design review, test plan, protocol models |
| `model/` | Murphi protocol models |
| `sw/` | register header |

## Running

The test command, which CI runs through `.ci/run`, is

```
make lint test elab formal mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | unit testbenches and top-level tests listed in `dv/tests/cases` |
| `make elab` | Yosys reads both builds and fails on a latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs listed in [doc/formal.rst](doc/formal.rst) |
| `make mutants` | runs the deliberate test bugs of the enabled units against their tests |
| `make model` | Murphi protocol models (needs the Debian package rumur; outside CI) |

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with bitwuzla, and Verible.

## Results

Figures from `make test` (top-level tests, seed 1), both builds.

| Target | Requirement | Large build | Small build | Test |
|---|---|---|---|---|
| Memory-port data cycles, random 64-byte reads, fixed 40-cycle latency | at least 90% on every port | 94.28% (lowest port) | 98.45% (lowest port) | `mem_util` |
| Fairness, one host at four times its share, 64-byte reads, 100,000 cycles | every host within 5% | 0.01% | 0.00% | `fairness_64` |
| Fairness, the heavy host in 256-byte bursts | every host within 5% | 0.03% | 0.01% | `fairness_256` |
| Unloaded read, host port to memory port | at most 8 cycles | 8 | 8 | `latency` |
| Unloaded read, memory port to host port | at most 4 cycles | 4 | 4 | `latency` |
| Unloaded write, host AW to memory AW, and memory to B | none stated | 10 and 3 | 10 and 3 | `latency` |
| 64 KiB release under full load, every port in use | within 3,000 cycles, others keep 80% | 967 cycles, 80.3% | 1,688 cycles, 84.8% | `release_load` |
| 64 KiB release under full load, one memory port in use | within 3,000 cycles, others keep 80% | not run | 3,163 cycles, 86.4% (missed) | `release_load_one_port` |

Unit testbenches, their independent models and what they sweep are listed in
`dv/tests/cases/unit_tests.txt` and described in
[doc/test_plan.rst](doc/test_plan.rst). Of the 30 deliberate test bugs in
`dv/tests/cases/mutants.tsv`, `make mutants` runs those of the enabled units;
two survivors are waived with their reasons in
`dv/tests/cases/mutants_waived.txt`. The protocol models and their figures are
in [doc/models.rst](doc/models.rst).

## Known issues

| Item | Reason |
|---|---|
| `release_load_one_port` fails (3,163 cycles against 3,000) | With one memory port in use in the small build, 512 zero lines share one port with the other hosts' traffic, and no schedule meets both 3,000 cycles and 80% bandwidth for the others. Listed since the design review. |
| Synthesis and timing at 320 MHz on ASAP7 are not done | Neither build has been synthesized and timed, and the repository has no synthesis flow yet. Trial runs of the tracker, return crossbar, port arbiter, maintenance engine and token bucket alone, synthesized but not placed, met 3,125 ps at the slow corner. |
| Coverage (90% of lines and branches) is not measured | No coverage run has been made, so `make coverage` does not exist. |
| Formal proofs at full size | The tracker and the ID order are proved by induction only with a window of entries in use, and at full use bounded (depths 8 and 7); the 16-host port arbiter is bounded at depth 6. See [doc/formal.rst](doc/formal.rst). |
| CI time is over its ten-minute aim | The large build's testbench alone compiles for several minutes and the mutant runs rebuild a unit testbench each. |
| A block reset relies on the DRAM controllers | A response to a transfer issued before the reset is dropped only while its ID holds no new line; initialization keeps the memory ports idle for 2,048 cycles, so a controller that can answer later must be reset with the block. An AW or W taken on the first edge of the reset stays with the controller, and the specification does not yet say what the controller does with such a half-sent write. |
| Load level in RUSER and BUSER | Checked exactly only in the `commands` test; elsewhere only the level of answers without memory access is checked. |
| Mutant rows of the extent map, channel map, maintenance engine, return crossbar and pull network | None was drawn for them in the table of 30; their unit testbenches run in `make test`. |
