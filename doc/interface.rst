Colima-PMC interface specification
==================================

Colima-PMC lends pooled DRAM to hosts. Each host reaches the block through an
AXI4 slave port, each DRAM controller sits behind an AXI4 master port, and a
management processor programs the block through a 32-bit APB mailbox. A host
request is decoded against the host's windows, stripped of the host's
interleave, translated through the host's forward map to a device address,
steered to a memory port by the channel interleave and admitted into that
port's tracker. Read data returns through the memory port's read buffer and
the host port's reorder buffer. The block runs on one clock and one
synchronous active-low reset.

This document defines what is seen at the ports and registers. It is the
reference for the testbench and its reference model.

Builds
------

Both builds come from the top module ``clm_pmc`` through its parameters.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large build
     - Small build
   * - ``NUM_HOSTS``
     - 16
     - 4
   * - ``NUM_PORTS``
     - 8
     - 2
   * - ``DEV_AW`` (device address bits)
     - 42 (4 TiB)
     - 38 (256 GiB)
   * - ``FMAP_ENTRIES`` (forward map entries per host)
     - 2,048
     - 512
   * - ``OWN_ENTRIES`` (ownership table entries)
     - 16,384
     - 2,048
   * - Trackers per memory port
     - 64
     - 64
   * - Lines in flight
     - 512
     - 128

The clock target is 320 MHz on ASAP7 at the slow corner. A line is 64 bytes.
At 320 MHz one line a cycle is 20.48 GB/s.

Ports
-----

All signals are sampled on the rising edge of ``i_clk``. Per-host and per-port
signals are packed arrays indexed by host or memory port number, for example
``i_h_araddr[h]``.

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``o_irq``
     - out
     - 1
     - interrupt, level, active high

Host ports (AXI4 slave, one per host)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``i_h_awvalid``, ``o_h_awready``
     - in, out
     - 1
     - write address handshake
   * - ``i_h_awid``
     - in
     - 8
     - write ID
   * - ``i_h_awaddr``
     - in
     - 52
     - host address
   * - ``i_h_awlen``
     - in
     - 8
     - beats minus one
   * - ``i_h_awsize``
     - in
     - 3
     - log2 of bytes per beat
   * - ``i_h_awburst``
     - in
     - 2
     - FIXED 0, INCR 1, WRAP 2
   * - ``i_h_awlock``
     - in
     - 1
     - exclusive access
   * - ``i_h_wvalid``, ``o_h_wready``
     - in, out
     - 1
     - write data handshake
   * - ``i_h_wdata``
     - in
     - 512
     - write data
   * - ``i_h_wstrb``
     - in
     - 64
     - byte strobes
   * - ``i_h_wlast``
     - in
     - 1
     - last beat (not used by the block; beats are counted from AWLEN)
   * - ``o_h_bvalid``, ``i_h_bready``
     - out, in
     - 1
     - write response handshake
   * - ``o_h_bid``
     - out
     - 8
     - write response ID
   * - ``o_h_bresp``
     - out
     - 2
     - OKAY 0, SLVERR 2, DECERR 3
   * - ``o_h_buser``
     - out
     - 2
     - load level
   * - ``i_h_arvalid``, ``o_h_arready``
     - in, out
     - 1
     - read address handshake
   * - ``i_h_arid``, ``i_h_araddr``, ``i_h_arlen``, ``i_h_arsize``, ``i_h_arburst``, ``i_h_arlock``
     - in
     - 8, 52, 8, 3, 2, 1
     - as for writes
   * - ``o_h_rvalid``, ``i_h_rready``
     - out, in
     - 1
     - read data handshake
   * - ``o_h_rid``
     - out
     - 8
     - read ID
   * - ``o_h_rdata``
     - out
     - 512
     - read data
   * - ``o_h_rresp``
     - out
     - 2
     - OKAY 0, SLVERR 2, DECERR 3, per beat
   * - ``o_h_rlast``
     - out
     - 1
     - last beat
   * - ``o_h_ruser``
     - out
     - 2
     - load level

Memory ports (AXI4 master, one per memory port)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``o_m_awvalid``, ``i_m_awready``
     - out, in
     - 1
     - write address handshake
   * - ``o_m_awid``
     - out
     - 6
     - tracker index
   * - ``o_m_awaddr``
     - out
     - ``DEV_AW``
     - port-local byte address, 64-byte aligned
   * - ``o_m_awlen``, ``o_m_awsize``, ``o_m_awburst``
     - out
     - 8, 3, 2
     - always 0, 6 and INCR
   * - ``o_m_wvalid``, ``i_m_wready``
     - out, in
     - 1
     - write data handshake
   * - ``o_m_wdata``, ``o_m_wstrb``, ``o_m_wlast``
     - out
     - 512, 64, 1
     - one beat, WLAST always 1
   * - ``i_m_bvalid``, ``o_m_bready``
     - in, out
     - 1
     - write response handshake, BREADY high except in reset and the cycle
       after it (see Reset and initialization)
   * - ``i_m_bid``, ``i_m_bresp``
     - in
     - 6, 2
     - ID and response
   * - ``o_m_arvalid``, ``i_m_arready``
     - out, in
     - 1
     - read address handshake
   * - ``o_m_arid``, ``o_m_araddr``, ``o_m_arlen``, ``o_m_arsize``, ``o_m_arburst``
     - out
     - 6, ``DEV_AW``, 8, 3, 2
     - as for writes
   * - ``i_m_rvalid``, ``o_m_rready``
     - in, out
     - 1
     - read data handshake, RREADY high except in reset and the cycle after
       it (see Reset and initialization)
   * - ``i_m_rid``, ``i_m_rdata``, ``i_m_rresp``, ``i_m_rlast``
     - in
     - 6, 512, 2, 1
     - one beat per read
   * - ``i_m_ruser``
     - in
     - 1
     - poison

APB mailbox
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB control
   * - ``i_paddr``
     - in
     - 12
     - byte address
   * - ``i_pwdata``, ``o_prdata``
     - in, out
     - 32
     - data
   * - ``o_pready``
     - out
     - 1
     - high except in reset and the cycle after it (see Reset and
       initialization)
   * - ``o_pslverr``
     - out
     - 1
     - error, see the register map

Host transactions
-----------------

Bursts
~~~~~~

The data bus is one line wide. A beat of AxSIZE below 64 bytes uses the byte
lanes of its own address within the line, so a narrow read beat returns the
whole line that holds its address and a narrow write beat is merged into its
line by its strobes.

INCR and WRAP bursts are served. The first byte of an INCR burst is AxADDR and
its last byte is ``(AxADDR & ~(2^AxSIZE - 1)) + (AxLEN + 1) * 2^AxSIZE - 1``.
A WRAP burst covers its container, ``(AxLEN + 1) * 2^AxSIZE`` bytes aligned to
their own size. The lines a burst touches are those from its first to its last
byte. A burst touches at most five lines (an unaligned narrow INCR burst of
256 bytes touches five).

The following bursts are answered SLVERR with no memory access and logged as
decode errors, also when their address hits no window:

* FIXED bursts,
* AxSIZE above 6,
* more than 256 bytes, that is ``(AxLEN + 1) * 2^AxSIZE > 256``,
* WRAP with AxLEN other than 1, 3, 7 or 15, or with AxADDR not aligned to
  AxSIZE,
* INCR bursts whose last byte lies in another 4 KiB page than the first.

Exclusive accesses (AxLOCK = 1) are served as normal accesses and answered
OKAY, which tells the master that exclusive access is not supported.

Responses
~~~~~~~~~

A read burst is answered with AxLEN + 1 beats, back to back once the first beat
is valid, RLAST on the last. Each beat carries the whole line that holds the
beat's address. A write is answered with one B once every line of the write has
been accepted by its memory port (its AW and W handshakes at the DRAM
controller are both done).

Responses with the same AXI ID are returned in the order the requests were
accepted, reads and writes separately. Responses with different IDs may be
returned in any order, and R beats of different bursts are never interleaved.

A request that fails a check still answers in its ID order. A failed read
returns AxLEN + 1 beats of zero data, each with the error response. A failed
write absorbs all its W beats and then answers with the error response.

RUSER and BUSER carry the load level (0 to 3) of the request: the highest level
among the memory ports that served its lines, each sampled when the line was
admitted. A request answered without memory access carries level 0.

Backpressure
~~~~~~~~~~~~

The AR and AW channels of a host port each end in a two-entry input register.
ARREADY and AWREADY are high while the channel's input register has room,
except while the token bucket is negative, while the host is down or before
initialization completes. They do not depend on the AR, AW or W signals of the
same cycle.

A request leaves its input register when it is given a request tag (64 for
reads and 64 for writes) and a reorder-buffer or write-buffer line for each
line of the request (64 each). The port allocates at most one request a cycle,
alternating between reads and writes when both wait, and allocates nothing
while the token bucket is negative. A host can therefore have up to 66 reads
and 66 writes outstanding, two of each waiting in the input register without a
tag. A write-buffer line is free again once its memory port has accepted the
line, so a host holding BREADY low can still have 66 four-line writes
outstanding. W beats are accepted in AW order, from the cycle after their AW is
allocated.

Memory transactions
-------------------

Every line is one single-beat transaction of 64 bytes (AxLEN 0, AxSIZE 6,
INCR). The ID is the index of the tracker entry that holds the line. The
address is the port-local address of the line. Write strobes are the merged
strobes of the host's write. Zero-fill writes have all strobes set and zero
data.

The block holds RREADY and BREADY high except in reset and the cycle after it
(see Reset and initialization). An R beat with RUSER set (poison), or
with RRESP other than OKAY, gives SLVERR on that line's beats at the host and a
log entry. A B with BRESP other than OKAY gives a log entry, because the host's
B has already been sent.

A line is outstanding at its DRAM controller from the cycle after its AR
handshake, or after the later of its AW and W handshakes, up to and including
the cycle of its R or B handshake. An R whose ID has no read outstanding, or a
B whose ID has no write outstanding, is accepted, discarded and logged as a
memory error (see Error log). Its RRESP, RUSER or BRESP is ignored. A
controller that is reset with the block never sends such a response. A late
response from before a reset whose ID already holds a new line of its kind
cannot be told apart from that line's response, and is taken as it.

At most one access per line is outstanding at a DRAM controller. Accesses to a
line are issued in their admission order, and each is issued (for a write, both
its AW and its W) only after the one before it has completed (R received, or B
received).

Address translation
-------------------

Windows
~~~~~~~

Each host has eight windows. A window has an enable, a base and a size in units
of 256 MiB (24 bits each), a number of ways (1, 2, 3, 4, 6, 8, 12 or 16), a
granule g of 256 B to 16 KiB (a power of two), a position (below ways) and a
logical base. A host address A hits window w when the window is enabled and
``base <= A[51:28] < base + size``. The lowest-numbered window that hits is
used. An address that hits no window is answered DECERR.

The window offset is ``o = A - (base << 28)``. For the check below, o is taken
at the first byte of the burst's first line and at the burst's last byte.

Interleave removal
~~~~~~~~~~~~~~~~~~

Write ways as ``m * 2^k`` with m = 1 or 3. The chunk index is ``c = o >> log2(g)``
and the byte within the granule is ``b = o mod g``. Then

* position = ``(((c >> k) mod m) << k) | (c mod 2^k)``,
* local chunk = ``(c >> k) div m``,
* local offset = ``(local chunk << log2(g)) | b``.

With ways above 1, the burst is answered DECERR when its position differs from
the window's position, or when its first line's start and its last byte fall in
different granules. With ways = 1 the local offset is o.

A window's size need not be a multiple of ways times granule, so its last
stripe can be partial. The share of window w is the number of its bytes at its
own position. With S = size << 28, stripe ``T = ways * g``, ``F = S div T`` and
``R = S mod T``, the share is ``F * g + min(max(R - position * g, 0), g)``.

Logical address
~~~~~~~~~~~~~~~

The logical base of window w is the sum, over the enabled windows of lower
index of the same host, of their shares each rounded up to a whole extent. The
bases are computed when SET_WINDOW runs, with the extent size then in force.
A base is kept modulo 2^52, so windows whose shares add up past 2^52 alias the
host's own extents.

The logical address is the window's logical base plus the local offset. With
extent size E (a power of two from 64 KiB to 1 GiB), the extent index is
``lx = logical div E`` and the offset in the extent is ``logical mod E``.

Forward map
~~~~~~~~~~~

Each host has a forward map of ``FMAP_ENTRIES`` entries, indexed by lx. An
entry holds a valid bit, a permission (RO or RW), an owner flag (set when the
host owns the extent, clear when it shares it) and a device extent index dx.
The request is answered SLVERR and an isolation violation is logged when lx is
at or beyond ``FMAP_ENTRIES``, when the entry is invalid, or when a write meets
an RO entry. Otherwise the device address is ``dx * E + (logical mod E)``.

Channel interleave
~~~~~~~~~~~~~~~~~~

The channel interleave spreads the device address over 2^P memory ports
(P = 0 to 3, never more ports than the build has) with a granule of 2^G bytes
(G = 8 to 12) and an optional XOR fold. For a device address D:

* without fold, port = ``D[G+P-1:G]``,
* with fold, port = ``D[G+P-1:G] ^ D[G+2P-1:G+P]``,
* port-local address = ``((D >> (G+P)) << G) | (D mod 2^G)``.

The port-local address drops the select bits, so the lines of one extent on one
port form one contiguous port-local range. With P = 0 every line goes to port 0
and the port-local address is D.

Split rule
~~~~~~~~~~

The lines of a burst are consecutive device lines. When the burst crosses a
channel-granule boundary and the lines on the two sides select different ports,
the burst is split into two pieces, one per port. When both sides select the
same port, which the fold can cause at a carry into the folded bits, the lines
are consecutive in port-local space and stay one piece. A burst of at most five
lines crosses at most one boundary, so it has at most two pieces. For example,
in the small build with two ports, a 256-byte granule and the fold on, a
four-line read at device address 0x1C0 selects port 1 on both sides of 0x200
and stays one piece.

Ordering
--------

Admission
~~~~~~~~~

A line is admitted when its memory port's arbiter grants it a tracker entry.
Admission defines the order of accesses to a line. Accesses to a line reach the
DRAM controller in admission order, one at a time. A read returns the data of
the latest write to its line that was admitted before it, or zeros if the last
thing admitted to the line was a zero-fill write. When that write is a host
write that the DRAM controller answered with an error, the read returns what
memory holds, because the block does not repeat such a write.

Requests that meet on one line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two writes of one host to one line
     - admitted in AW order
   * - Two reads of one host to one line
     - admitted in AR order
   * - A read and a write of one host to one line, neither answered when the
       other was issued
     - order free
   * - A write whose B the host received before it issued a read of the same
       line (any host)
     - the read returns that write's data or a later write's
   * - Accesses of different hosts to one line, none answered when the others
       were issued
     - order free, decided by arbitration; each read returns the latest write
       admitted before it
   * - A read-only sharer reads a line while the owner writes it
     - the read returns either the old or the new line, whole, as admitted
   * - A write that is answered with an error
     - never reaches memory

Requests that meet on one resource
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - AR and AW valid in one cycle at one host port
     - one is taken, round-robin
   * - Requests of several hosts for one memory port
     - deficit round-robin by weight, see QoS
   * - Read lines of several hosts waiting at one memory port
     - deficit round-robin by weight, see QoS
   * - Read lines of several memory ports for one host
     - one line a cycle, round-robin; order within an ID is kept by the
       reorder buffer
   * - Several memory ports pulling write data from one host
     - one pull a cycle, round-robin
   * - A forward map update and a lookup of the same host
     - the update takes that cycle from that host only; other hosts lose no
       cycle
   * - Log events of several sources in one cycle
     - logged in source order: hosts by index, then for each memory port its
       read event and then its write event

Release, host-down and zero-fill
--------------------------------

Epochs and the fence
~~~~~~~~~~~~~~~~~~~~

Every host has a 1-bit epoch. A request takes its host's epoch in the cycle its
forward map entry is read and carries it with the entry. Its lines count
against the host and that epoch from that cycle until each line completes at
memory (for a read, until it is delivered to the host port; for a write, until
its DRAM B has arrived and its write-accepted notice has reached the host port),
is answered without memory access, or is dropped by HOST_DOWN. The tracker
entry of a line is freed at the same point, so a host whose lines have all left
the counts holds no tracker entry and is owed no notice.

RELEASE_EXTENT host=h lx=x checks the entry and the ownership table, then in
one cycle invalidates the forward map entry (the cut-off) and flips h's epoch.
Every lookup before that cycle saw the old entry and the old epoch; every
lookup after it sees the invalid entry and answers SLVERR. The fence waits until
no line of h's old epoch is left.

* A sharer's release then clears its sharer bit and completes.
* An owner's release then zero-fills the extent and completes when every
  zero-fill write has its B. The ownership entry becomes FREE.

The engine runs the releases in its queue one at a time, in command order, each
through its fence, zero-fill and completion. A sharer's release therefore waits
behind the zero-fill of an owner's release queued before it, however long that
takes.

Zero-fill writes are admitted after every access of the old epoch has
completed, so they follow every earlier access to the extent. Each memory port
p of the 2^P in use writes zeros over the port-local lines
``[(dx * E) >> P, ((dx + 1) * E) >> P)``, taking its programmed share of the
port's cycles plus the releasing host's own arbitration turns. If any zero-fill
write is answered with an error, the whole pass runs once more. If a write of
the second pass fails too, the release completes with status ZERO_FAIL and the
ownership entry stays RELEASING, so the extent cannot be added or shared again
until reset.

Requests in flight at a release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request of the releasing host to the extent whose lookup came before the
cut-off completes normally, and the release waits for it. One whose lookup came
after is answered SLVERR with an isolation violation. Which of the two a request
near the cut-off meets is free.

HOST_DOWN
~~~~~~~~~

HOST_DOWN host=h stops the host port of h in a fixed cycle after the executor
takes the command from the command queue, as the table below gives (see also
Executor timing). The stop does not depend on the state of the host. Requests
in flight, a negative token bucket and a release pending for h do not delay
it.

From the cycle of the stop until HOST_UP the port holds AWREADY, WREADY and
ARREADY low and RVALID and BVALID low. The last handshake of the host on every
channel therefore falls in the cycle before the stop or earlier, an R or B
that is waiting is withdrawn, and a read burst can end without RLAST. Every
request not yet admitted is dropped and never answered, a partly received write
burst included. A failed request is logged if its check (cycle 5 in Latency)
came before the stop, and not otherwise.

From the cycle of the stop the arbiters of the memory ports start no piece of
h. A piece whose first line was admitted before that cycle is admitted whole,
one line a cycle, so each memory port admits at most four more lines of h.
Lines already admitted run to completion at memory and their responses are
discarded, so a write burst may reach memory in part.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - A
     - access phase of the CMD write of HOST_DOWN
   * - T
     - the executor takes the command, at the earliest A + 1
   * - T + 2
     - the port stops, and no piece of h starts at any memory port
   * - T + 4
     - the response is in the response FIFO
   * - T + 5
     - the last line of h is admitted at a memory port, at the latest

Because the executor starts no command while the response FIFO is full, the
stop has no bound while software leaves that FIFO full.

HOST_DOWN completes when the host holds no line and no tracker entry and every
earlier operation for h has completed. The host stays down until HOST_UP, which
restarts its port with no request in flight and reopens it in cycle T + 3, T
being the cycle in which the executor takes HOST_UP. Its extents stay mapped.

Commands against pending operations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A command other than HOST_DOWN that names a host, or a dx, with a release or
host-down pending returns BUSY. In particular ADD_EXTENT of an extent whose
release has not completed returns BUSY, and succeeds after the completion
record has been pushed. A RELEASE_EXTENT that finds the engine's queue of four
full returns BUSY.

QoS
---

Each memory port's arbiter grants one line a cycle among the hosts' queued
pieces and the zero-fill engine. The lines of a piece are admitted in
consecutive cycles, and a piece starts only when the port has a free tracker
entry for each of its lines and the host's quota at that port covers them.

.. list-table::
   :header-rows: 1

   * - Setting
     - Unit
     - Range
     - Reset
   * - weight
     - share of each port, as a ratio between hosts
     - 1 to 255
     - 1
   * - cap
     - 1/256 line per cycle (75 is about 6 GB/s); 0 means no cap
     - 0 to 65,535
     - 0
   * - quota
     - tracker entries per memory port
     - 5 to 64
     - 64
   * - zero-fill share
     - 1/256 of a port's cycles
     - 1 to 256
     - 32 (one eighth)
   * - load levels 1, 2, 3
     - lines
     - 0 to 1,023, level 1 <= level 2 <= level 3
     - 32, 64, 96

Hosts are served by deficit round-robin. Each round adds the host's weight
times four lines to its deficit, a piece is charged its line count, and a
negative balance carries into the next round. When the turn belongs to a host
whose piece does not fit the free tracker entries, the port grants no other
host until it fits. A host with a release fence pending has its old-epoch
pieces ranked just behind zero-fill at every port.

A read keeps its tracker entry and reorder-buffer line until its line has been
returned to the host port, so each memory port also returns its read lines by
deficit round-robin among the hosts it holds lines for, with rounds as above,
and every line returned is charged. A host with no line waiting when a return round begins drops its
credit and is refilled with its first line of that round. A host takes one
line a cycle, so when several ports choose one host in the same cycle it takes
the line of one of them, round-robin, and each other port may return the line
of a host that no port chose, charged in the same way.

The cap is a token bucket per host, refilled every cycle by the cap up to 32
lines and charged the line count of every request that the host port takes
from its input registers, in the cycle after it is taken. While the bucket is
negative the port takes no request from its input registers and holds ARREADY
and AWREADY low.

A cap of 0 turns the bucket off. The bucket is then held full, charges are
ignored and it is never negative. A cap of 0 set while the bucket is negative
fills the bucket at once, whatever the debt, so from the cycle in which the new
cap takes effect the bucket no longer holds ARREADY and AWREADY low and each
follows the room in its input register. An input register that holds two
requests has room from the cycle after the first of them is taken. A nonzero
cap set later starts from a full bucket, and a change from one nonzero cap to
another keeps the balance.

The load level of a port is the number of load-level thresholds that its
tracker entries in use plus its queued lines reach (0 to 3).

The arbiters, the return rounds and the token buckets apply the settings of a
SET_QOS that the executor takes in cycle T (see Executor timing) from cycle
T + 4, and pieces admitted before cycle T + 3 are judged by the previous
settings. The token
bucket takes the new cap in cycle T + 4 exactly.

Management
----------

The mailbox takes commands into an 8-entry command queue. The executor runs
them one at a time, in order, and pushes a response with a status for every
command into an 8-entry response FIFO. It does not start a command while the
response FIFO is full, nor before initialization has completed. RELEASE_EXTENT
and HOST_DOWN are slow: their response tells that the operation has started (or
why not), and a completion record follows in the 8-entry completion FIFO when
the operation finishes. The engine holds a finished operation while the
completion FIFO is full.

Executor timing
~~~~~~~~~~~~~~~

The executor takes the command at the head of the queue in a cycle in which it
is idle, initialization has completed, the response FIFO is not full and no
finished operation is taken. A finished operation is taken ahead of a command
whenever the completion FIFO has room. While that FIFO is full it waits, and
commands are still taken. A command whose CMD write has its access phase in
cycle A is taken in cycle A + 1 at the earliest. It is taken in A + 1 when in
that cycle it is alone in the queue, the executor is idle, the response FIFO
is not full and no finished operation is taken. Every cycle from A + 1 until
the command is taken is one in which the executor is busy with a command ahead
of it or with a finished operation, or waits because the response FIFO is full.
A RESP_POP write whose access phase is in cycle P leaves room in the response
FIFO from cycle P + 1.

The table gives the cycles from taking a command or a finished operation to the
first cycle in which the executor can take the next. The response of a command
is in the response FIFO from that cycle.

.. list-table::
   :header-rows: 1

   * - Command or finished operation
     - Cycles
   * - a command answered before any table read: SET_EXTENT_SIZE,
       SET_CHANNEL, SET_QOS, SET_ZERO_SHARE, SET_LOAD_LEVELS, an unknown opcode,
       READ_LOG with LOG_EMPTY, and BAD_ARG, BUSY, NOT_EMPTY or ALREADY from
       the first checks of any command
     - 3
   * - HOST_DOWN, HOST_UP or READ_LOG with OK
     - 4
   * - ADD_EXTENT, SHARE_EXTENT or RELEASE_EXTENT answered from the forward
       map entry (ALREADY for a valid entry, NOT_MAPPED, BUSY for the dx of a
       release)
     - 8
   * - ADD_EXTENT, SHARE_EXTENT or RELEASE_EXTENT answered from the ownership
       entry (NOT_FREE, NOT_OWNED, ALREADY, HAS_SHARERS, BUSY for a full
       engine queue)
     - 12
   * - ADD_EXTENT, SHARE_EXTENT or RELEASE_EXTENT with OK
     - 13
   * - SET_WINDOW with OK
     - 21, plus 4 for each enabled window among windows 0 to 6 of the host
       with ways 1, 2, 4, 8 or 16 and 16 for each with ways 3, 6 or 12, counted
       after the update (at most 133)
   * - a finished HOST_DOWN or owner release
     - 3
   * - a finished sharer release
     - 6

Register map
~~~~~~~~~~~~

APB accesses complete in one cycle, with no wait states except in reset and
the cycle after it (see Reset and initialization). Any offset not
listed, unaligned ones included, is undefined. A read of an undefined address
returns 0 with PSLVERR. A write to an undefined address, or
to a read-only register, is ignored with PSLVERR. A read of a write-only
register returns 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x434C4D01
   * - 0x004
     - BUILD
     - RO
     - [7:0] hosts, [15:8] memory ports, [23:16] device address bits
   * - 0x008
     - STATUS
     - RO
     - [0] INIT_DONE, [7:4] command queue level, [11:8] response FIFO level,
       [15:12] completion FIFO level, [22:16] log level, [24] engine busy (an
       operation is queued, running, or waiting to complete)
   * - 0x00C
     - LOST
     - RO
     - number of lost log events, saturating at 0xFFFFFFFF
   * - 0x010
     - INT_STATUS
     - RW1C
     - [0] COMP: completion FIFO not empty; [1] LOG: log not empty;
       [2] LOST: an event was lost (sticky); [3] CMD_OVF: a command was
       refused because the queue was full (sticky); [4] RESP: response FIFO
       not empty. Bits 0, 1 and 4 follow their FIFOs and ignore writes.
   * - 0x014
     - INT_ENABLE
     - RW
     - [4:0], one enable per INT_STATUS bit, reset 0
   * - 0x020
     - ARG0
     - RW
     - command argument 0
   * - 0x024
     - ARG1
     - RW
     - command argument 1
   * - 0x028
     - ARG2
     - RW
     - command argument 2
   * - 0x02C
     - ARG3
     - RW
     - command argument 3
   * - 0x030
     - CMD
     - WO
     - [7:0] opcode, [15:8] tag. A write pushes the opcode, the tag and ARG0
       to ARG3 into the command queue. If the queue is full the command is
       dropped, CMD_OVF is set and PSLVERR is returned.
   * - 0x040
     - RESP
     - RO
     - [0] VALID, [7:4] status, [15:8] tag, [23:16] opcode of the oldest
       response
   * - 0x044
     - RESP_DATA0
     - RO
     - READ_LOG entry word 0, else 0
   * - 0x048
     - RESP_DATA1
     - RO
     - READ_LOG entry word 1, else 0
   * - 0x04C
     - RESP_DATA2
     - RO
     - READ_LOG entry word 2, else 0
   * - 0x050
     - RESP_DATA3
     - RO
     - READ_LOG entry word 3, else 0
   * - 0x054
     - RESP_POP
     - WO
     - any write removes the oldest response, no effect when empty
   * - 0x060
     - COMP
     - RO
     - [0] VALID, [7:4] status, [15:8] tag, [23:16] opcode, [27:24] host of the
       oldest completion record
   * - 0x064
     - COMP_DATA
     - RO
     - [13:0] dx, [26:16] lx of a release, 0 for HOST_DOWN
   * - 0x068
     - COMP_POP
     - WO
     - any write removes the oldest completion record

The interrupt output is high while any bit of INT_STATUS and INT_ENABLE is set
in both. The register header ``sw/clm_pmc_regs.h`` gives these offsets, fields,
opcodes and status codes to software.

Commands
~~~~~~~~

Fields not listed are ignored. Checks are made in the order given, and the
first that fails gives the status. E denotes the extent size in force and
``DX_LIMIT`` is the smaller of ``OWN_ENTRIES`` and ``2^DEV_AW / E``.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Command
     - Arguments
     - Statuses, in check order
   * - 0x01
     - SET_EXTENT_SIZE
     - ARG0[4:0] log2 of E, 16 (64 KiB) to 30 (1 GiB)
     - BAD_ARG out of range; NOT_EMPTY while any ownership entry is not FREE or
       any window of any host is enabled; OK
   * - 0x02
     - SET_CHANNEL
     - ARG0[1:0] P, [7:4] G (8 to 12), [8] fold
     - BAD_ARG when 2^P exceeds the ports or G is out of range; NOT_EMPTY
       while any ownership entry is not FREE; OK
   * - 0x03
     - SET_WINDOW
     - ARG0[3:0] host, [10:8] window, [16] enable; ARG1[23:0] base;
       ARG2[23:0] size; ARG3[4:0] ways, [11:8] log2 of the granule (8 to 14),
       [19:16] position
     - BAD_ARG for a host out of range, or, with enable set, a size of 0, a
       base plus size above 2^24, ways not in {1, 2, 3, 4, 6, 8, 12, 16}, a
       granule out of range or a position not below ways; BUSY when the host
       has an operation pending; NOT_EMPTY while the host maps any extent; OK
   * - 0x04
     - ADD_EXTENT
     - ARG0[3:0] host, [8] RW; ARG1[10:0] lx; ARG2[13:0] dx
     - BAD_ARG for host, lx at or beyond ``FMAP_ENTRIES``, or dx at or beyond
       ``DX_LIMIT``; BUSY when the host or dx has an operation pending;
       ALREADY when the host's entry lx is valid; NOT_FREE when dx is not
       FREE; OK
   * - 0x05
     - SHARE_EXTENT
     - as ADD_EXTENT
     - BAD_ARG; BUSY; ALREADY when the host's entry lx is valid; NOT_OWNED when
       dx is not OWNED; ALREADY when the host owns or already shares dx; OK
   * - 0x06
     - RELEASE_EXTENT
     - ARG0[3:0] host; ARG1[10:0] lx
     - BAD_ARG; BUSY when the host has an operation pending; NOT_MAPPED when
       the entry is invalid; BUSY when its dx has an operation pending;
       HAS_SHARERS when the host owns dx and dx has sharers; BUSY when the
       engine's queue is full; OK (started). Completion: OK, or ZERO_FAIL for
       an owner's release
   * - 0x07
     - SET_QOS
     - ARG0[3:0] host; ARG1[7:0] weight; ARG2[15:0] cap; ARG3[6:0] quota
     - BAD_ARG for host, a weight of 0, or a quota outside 5 to 64; BUSY when
       the host has an operation pending; OK
   * - 0x08
     - SET_ZERO_SHARE
     - ARG0[8:0] share
     - BAD_ARG outside 1 to 256; OK
   * - 0x09
     - SET_LOAD_LEVELS
     - ARG0[9:0] level 1; ARG1[9:0] level 2; ARG2[9:0] level 3
     - BAD_ARG unless level 1 <= level 2 <= level 3; OK
   * - 0x0A
     - HOST_DOWN
     - ARG0[3:0] host
     - BAD_ARG; ALREADY when the host is down or going down; OK (started).
       Completion: OK
   * - 0x0B
     - HOST_UP
     - ARG0[3:0] host
     - BAD_ARG; BUSY when the host has an operation pending, HOST_DOWN
       included; ALREADY when the host is up; OK
   * - 0x0C
     - READ_LOG
     - none
     - LOG_EMPTY; OK with the oldest entry in RESP_DATA0 to RESP_DATA3, which
       is removed from the log

Any other opcode returns BAD_OPCODE. ADD_EXTENT writes the ownership entry as
OWNED by the host with no sharers and the forward map entry as valid, owner,
with the given permission. SHARE_EXTENT sets the host's sharer bit and writes
the forward map entry as valid, not owner, with the given permission. The
reset values of the channel interleave are P = log2(``NUM_PORTS``), G = 8 and
no fold, and the extent size is 64 KiB. All windows are disabled at reset.

Status codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - OK
     - done, or started for a slow command
   * - 1
     - BAD_OPCODE
     - unknown opcode
   * - 2
     - BAD_ARG
     - an argument is out of range
   * - 3
     - BUSY
     - an operation on the host or extent is pending, or the engine queue is
       full
   * - 4
     - NOT_EMPTY
     - the pool, or the host's map, is not empty
   * - 5
     - NOT_FREE
     - the extent is owned or releasing
   * - 6
     - NOT_MAPPED
     - the host's entry is invalid
   * - 7
     - HAS_SHARERS
     - an owner release while sharers remain
   * - 8
     - ALREADY
     - the entry, the holding or the host state already exists
   * - 9
     - LOG_EMPTY
     - READ_LOG with an empty log
   * - 10
     - ZERO_FAIL
     - a zero-fill write failed twice; the extent stays RELEASING
   * - 12
     - NOT_OWNED
     - SHARE_EXTENT of an extent that is not OWNED

Error log
~~~~~~~~~

The error log holds 64 entries. Each source (each host port, and the read side
and write side of each memory port) has a one-entry holding register. Each
cycle the log takes the oldest held event, so entries are in the order the
events occurred, with events of one cycle in source order. A holding register
emptied in a cycle takes that cycle's event. While the log is full, held events
stay in their holding registers. An event that finds its holding register full
is counted in LOST and sets INT_STATUS.LOST, so a full log with every source
holding one event loses each further event of those sources. READ_LOG returns and removes the oldest entry.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - RESP_DATA0
     - [1:0]
     - type: 0 decode error, 1 isolation violation, 2 poison, 3 memory error
   * - RESP_DATA0
     - [7:4]
     - host (the releasing host for a zero-fill write, 0 for a response without
       a line)
   * - RESP_DATA0
     - [10:8]
     - memory port (0 for host events)
   * - RESP_DATA0
     - [23:16]
     - AXI ID for host events; the host port's request tag for memory events,
       0 for a zero-fill write; RID or BID for a response without a line
   * - RESP_DATA1
     - [31:0]
     - address bits 31 to 0
   * - RESP_DATA2
     - [19:0]
     - address bits 51 to 32
   * - RESP_DATA3
     - [31:0]
     - timestamp: the cycle of the event, 0 in the first cycle after reset,
       wrapping

A failed host request is stamped with the cycle after its check (cycle 6 in
Latency), a memory event with the second cycle after its R or B handshake. The
address is the request's host address for host events and the line's
port-local byte address for memory events. A response without a line, an R or
B whose ID has no outstanding line of its kind, is logged as a memory error of
its memory port with the address all ones (0xF_FFFF_FFFF_FFFF), which no line
address takes. Such an R is logged by the read side and such a B by the write
side.

Errors
~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Response
     - Logged as
   * - no window hit, wrong interleave position, burst across a host granule
     - DECERR
     - decode error
   * - FIXED burst, more than 256 bytes, other illegal burst
     - SLVERR
     - decode error
   * - lx at or beyond the map, invalid entry, write to RO
     - SLVERR
     - isolation violation
   * - poison on a read line
     - SLVERR on that line's beats
     - poison
   * - DRAM error response on a read
     - SLVERR on that line's beats
     - memory error
   * - DRAM error response on a write
     - none, B already sent
     - memory error
   * - R or B whose ID has no outstanding line of its kind
     - none, the response is discarded
     - memory error
   * - request while the host is down
     - not accepted
     - none

Reset and initialization
------------------------

The block has one clock and one reset. Reset clears all control state: request
tags, queues, trackers, the engine, the command and response FIFOs, the error
log, the configuration registers (to the reset values above) and the epochs.
RAM contents are not cleared by reset. After reset the extent map writes every
forward map entry invalid and every ownership entry FREE, all hosts in parallel
and the ownership table in banks, within 2,048 cycles in either build.
STATUS.INIT_DONE then rises.

The first cycle after reset is the cycle after the last rising edge of
``i_clk`` that samples ``i_rst_n`` low. Host ports hold AWREADY, WREADY and
ARREADY low during reset and until initialization completes. PREADY, and the
RREADY and BREADY of every memory port, come from registers that the reset
clears. Each is low from the cycle after the first rising edge that samples
``i_rst_n`` low through the first cycle after reset, and high from the second
cycle after reset. An APB access whose access phase falls while PREADY is low
is held with PREADY low and no effect, and completes in the first cycle in
which PREADY is high, with the effect and PSLVERR that the register map gives.
Commands wait in the queue until initialization completes. An R or B presented
while RREADY or BREADY is low is not taken, and the DRAM controller holds it.
Once the ready is high it is taken, and because the reset left no line
outstanding, it is discarded and logged as a response without a line (see
Error log).

The memory ports' ARVALID, AWVALID and WVALID also come from registers that the
reset clears. Up to the first rising edge that samples ``i_rst_n`` low, these
and the three ready outputs still show the state from before the reset, so an
AR, AW, W, R or B handshake or an APB access can complete on that edge. An R,
B or APB write that completes on that edge has no effect, and no log entry is
made. From the cycle after that edge the memory ports drive no VALID until
lines are admitted after initialization. The first access accepted at a host
port after reset sees no window enabled and is answered DECERR, unless the
windows and the map were programmed after the reset.

A reset of the block alone loses every transaction in flight. Host requests get
no response and must be abandoned by their masters. The DRAM controllers must
be reset with the block, so that no response to a transfer issued before the
reset arrives after it. A transfer whose handshake completes on the first edge
of the reset counts as issued before it. The block sends the AW and the W of a
line independently, so when the reset comes a memory port may have sent the AW
of one line without its W, or the W without its AW, for at most one line per
port. The controller must discard such a half-sent write with its own reset and
never pair it with a transfer sent after the reset. A write whose AW and W were
both sent may or may not have been performed. DRAM contents are otherwise kept.

Latency
-------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - AR or AW handshake at the host port
   * - 1
     - tag and buffer-line allocation, burst check, window decode, window offset
   * - 2
     - interleave removal, first modulo-3 stage
   * - 3
     - interleave removal, second modulo-3 stage, logical address, lx
   * - 4
     - forward map read, first cycle
   * - 5
     - forward map read, second cycle, permission check
   * - 6
     - device address, port select and split, link into the port's queue
   * - 7
     - arbitration, tracker allocation, hazard check
   * - 8
     - AR valid at the memory port

A write's data is pulled from the host's write buffer after its grant, so its
AW and W leave later than a read's AR. On the way back, an R handshake at the
memory port in cycle 0 gives RVALID at the host by cycle 4 when the block is
idle.

Throughput
----------

A memory port admits at most one line a cycle, reads and writes together. It
keeps that rate while lines are queued for it, it has free tracker entries and
its DRAM controller applies no backpressure. The R and W channels can each
carry one line a cycle, so with reads and writes mixed they share the admission
rate, and at half each every channel carries data on about half the cycles.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Figure
   * - Memory-port data cycles, random 64-byte reads from every host, memory at a
       fixed 40-cycle latency with no backpressure, both builds
     - at least 90% of cycles on every memory port
   * - Fairness, one host offering four times its share against 15 at equal
       weight that each keep more than their share queued, every memory port
       in use, delivered bandwidth counted in lines moved at the memory ports
       (the lines the deficit counters charge), over 100,000 cycles
     - every host within 5% of its weighted share
   * - Unloaded read latency
     - at most 8 cycles from host port to memory port and at most 4 cycles back
   * - RELEASE_EXTENT of a 64 KiB extent under full load, zero-fill included
     - within 3,000 cycles, every other host keeping at least 80% of its
       bandwidth
