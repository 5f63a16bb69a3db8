Protocol models
===============

The line ordering, the release fence and the zero-fill together form the
block's memory-ordering protocol. Two Murphi models check it: a message model
(``model/clm_msg.m``) and a cycle-by-cycle model of the request pipeline
(``model/clm_pipe.m``). ``make model`` generates a verifier from each with
rumur, compiles it with ``-O2 -mcx16`` and runs it. A model passes only when
rumur reports no error, which includes every cover point being reached. A run
longer than five minutes counts as a failure. The target is not part of CI.

Both models check the same four properties.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - property
     - how it is checked
   * - ownership
     - A reference copy of each host's holding is set when ADD_EXTENT or
       SHARE_EXTENT is accepted and cleared when the release completes. Every
       admission and every access that reaches the line must be allowed by
       it. When a release completes, no line of that host that passed its map
       read with a valid entry may still be waiting to reach memory.
   * - data
     - Each read records, at admission, the data of the latest write admitted
       before it, and must return exactly that. A read admitted after an
       ADD_EXTENT must not find data of an earlier holder. A free extent
       holds zeros.
   * - order
     - A reference queue holds the lines in admission order, and each access
       that reaches memory must be at its head. At most one access to the
       line is at memory at a time.
   * - deadlock
     - No state is without a successor, and from every reachable state a
       state is reachable in which no request, tracker entry, release or
       HOST_DOWN is outstanding (a rumur liveness property).

Both models also check that each host's per-epoch counts equal the lines
they stand for.

Message model
-------------

The message model has two hosts, one extent of one line, one memory port and
the maintenance engine. Each host port has two tags, and at most three
requests are in flight across both hosts. The tracker has three entries. The
hosts are a scalarset, as are tags and tracker entries, so rumur reduces the
state space by symmetry. Every step of a request is a separate rule: the map
read (entry, permission and epoch taken together), the permission check and
link into the host's list, admission with the hazard lookup, the hand-over of
a write to memory (which sends its write-accepted notice), the memory access,
the host port taking the notice, and delivery of read data. The memory side
may answer a zero-fill write with an error. The management side issues
ADD_EXTENT (with RW), SHARE_EXTENT (with RO or RW), RELEASE_EXTENT (owner and
sharer), HOST_DOWN and HOST_UP at any time. A refused command changes no
state, so only accepted commands are rules, and their guards are the
acceptance rules of the specification. These are BUSY while an operation is
pending on the host or the extent, HAS_SHARERS, ALREADY for a host that
already maps the extent, and the refusal of ADD_EXTENT for an extent that is
not free.

A message that its receiver does not expect stops the model with an error.
This covers a write-accepted notice for a tag that is not waiting for one, a
second notice for a tag, read data for a tag that is not waiting, and a
zero-fill response that the engine does not expect.

Pipeline model
--------------

The pipeline model advances every unit by one clock per rule. Each cycle
takes a new request for each host, a hold of host 0's link stage, the memory
port's AR and AW ready, a memory response, a command and the arbiter's
choice between the hosts as inputs. The stages match the request path as
follows.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - cycle
     - model step
   * - 4
     - Forward map read. The entry and the host's epoch are taken, and the
       line is counted under that epoch. A map update for the host takes this
       cycle, and the read waits.
   * - 5
     - Permission check on the entry taken in cycle 4. A failing request
       leaves the count. The request waits here while the link stage is held.
   * - 6
     - Link into the host's list. The link of host 0 can be held for any
       number of cycles, which stands for a lack of slots or for write data
       not yet complete.
   * - 7
     - Arbitration, tracker allocation and hazard lookup. The line moves from
       the host-port count to the tracker count in this cycle.
   * - 8
     - AR valid for a read. A write waits for its pull grant, which comes
       from a register, and pulls its data in cycles 9 and 10.
   * - 11
     - AW and W valid for a write.

A read completes at memory in the cycle of its R handshake, its data is
written to the read buffer in the next cycle, and the return crossbar
delivers it one cycle later, when the entry is freed. A write completes at
memory and is freed in the cycle of its B handshake. A RELEASE_EXTENT
accepted in cycle c writes the cut-off and flips the epoch in cycle c+1. From
cycle c+2 on the fence samples the host's count of the cycle before, which the
engine registers, and the tracker count of its own cycle. Maintenance wins the arbiter, and a
fencing host's old-epoch head ranks just behind it. Zero-fill writes take
the write timing above.

Each host issues up to two requests, and the tracker has three entries.
There are two start states. In the first, host 0 owns the extent and releases
it, and host 1 can then be given it by ADD_EXTENT. In the second, host 0
shares the extent that host 1 owns and writes, and releases its share.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 20 20 15 45

   * - model
     - states
     - time
     - result
   * - clm_msg
     - 818,616
     - 58 s
     - no error, 6 cover points reached
   * - clm_pipe
     - 75,149
     - 17 s
     - no error, 4 cover points reached

The figures are from ``make model`` on an 8-core machine that was also
running other jobs.

The cover points show that the interesting cases are reached. Among them, a
request that read a valid entry before the cut-off waits in the check stage
behind a held link while the fence is sampled, a sharer's read and the
owner's write sit in the tracker together, and a zero-fill pass is run again
after an error response.

What the models leave out
-------------------------

The models have one extent of one line and one memory port, so multi-line
pieces, burst splitting and several ports are not modeled. The arbiter's
choice between hosts is free, which covers every weighted round-robin outcome
but checks no fairness, quota or token bucket. The deadlock property is that
every operation can still complete from any state. It does not show that an
operation completes while other hosts keep sending traffic. In the message
model, all host writes carry the same nonzero data, so a read that returned an
older write is caught by the order check and not by the data check. An owner
with RO permission is not modeled. Write data arrives with its address. Only
zero-fill writes get error responses, and reads are never poisoned. HOST_DOWN
is issued only to a host that is up. The engine's queue of four never fills,
because one extent allows one release at a time. The pipeline model leaves out
HOST_DOWN, HOST_UP, SHARE_EXTENT commands, memory errors, the host stages
before cycle 4, held links of host 1, the write-accepted notice and the host's
responses. A held link also holds the requests behind it, so a read never
overtakes a host's earlier write that waits for its data.

The pipeline model stops each host at two requests, the fewest at which a
host's own requests collide, because a third request of host 0 takes the
model past the five-minute limit. Host 0 therefore never has a request in its
map read, check and link stages at once. In the first start state the tracker
never holds more than two lines, and a full tracker is reached only in the
second.

What the models found
---------------------

Each model was also run on modified copies, with one rule taken out at a
time, to show that the rule is needed. These runs are not part of
``make model``.

- With the epoch taken at the permission check instead of the map read, a
  request that read the entry before the cut-off and was held before its
  check takes the new epoch. Both models then complete the release while the
  request can still reach memory.
- If the hazard lookup links a new entry behind an entry whose R or B
  handshake happens in the admission cycle, the new entry waits for a
  completion that has already been signalled and never issues. The same
  happens if it links behind a read that has its data and is only waiting
  for the return path. The pipeline model reaches both deadlocks, and the
  message model the second.
- If a write's tracker entry is freed when its B arrives while its
  write-accepted notice is still on its way to the host port, HOST_DOWN can
  complete with the notice in flight. After HOST_UP the notice is still owed
  to a tag that the restarted port treats as free (message model).
- If the fence reads the tracker count one cycle later than the host-port
  count, a sharer's read admitted in the cycle of the first sample is seen
  in neither count, and it reaches memory after the release completes
  (pipeline model, sharer start state).
- For an owner's release the hazard chain alone orders the zero-fill write
  behind the owner's admitted lines of the same line. The tracker counts are
  what make a sharer's release safe. The pipeline model without them fails
  only from the sharer start state.
- If HOST_DOWN freed a host's admitted lines that wait in a hazard chain,
  two accesses to the line would be at memory together (message model).
- If a release whose zero-fill pass failed made the extent free, the next
  holder would read old data (message model). Without the second pass the
  message model reports only that its cover point is not reached, because
  the extent then stays releasing. The second pass is needed for
  availability, not for safety.

Rules decided for the models
----------------------------

The models follow the specification's rules for epochs, line counts, the
fence, HOST_DOWN, BUSY answers and the zero-fill retry. Where the
specification was silent, the following rules of the block were adopted.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - rule
     - reason
   * - The hazard lookup ignores an entry that has completed at memory (read
       data or write response received), including an entry whose response
       handshake is in the admission cycle.
     - A waiting entry is woken only by the completion of the entry it
       follows.
   * - A write's tracker entry is freed once its write response has arrived
       and the host port has taken its write-accepted notice, whichever is
       later. The line leaves the tracker count at the same time. A notice
       path of fixed one-cycle latency always delivers the notice by the
       cycle of the write response.
     - HOST_DOWN then completes only with nothing of the host in flight, so
       HOST_UP finds no notice owed to its restarted tags.
   * - The fence compares the host-port count and the tracker counts as they
       stood at the end of the same cycle.
     - Admission moves a line between the two counts in one cycle.
   * - A line of a stopped host is discarded at the host port on delivery,
       and is freed and leaves the counts as a delivered line does.
     - HOST_DOWN and a pending fence both wait for it.
   * - A refused command changes no state.
     - A BUSY answer cannot start half an operation.
