Credit protocol
===============

A source FI sends a unicast cell only against credit that the destination FI
granted, so the cells in flight to a destination never exceed its credit pool.
Sources ask for credit in whole segments, destinations grant whole segments,
and the destination puts each flow back in order and declares the cells that
never come lost. Every count in the protocol is cumulative and is refreshed, so
any entry may be lost, repeated or overtaken without harm beyond delay. Each
pair of FIs runs a session, and a reset of either FI, or a long loss of contact
between them, starts a new one with every count at zero.

A flow is a source FI, a destination FI and a class. The source side of a flow
is the VOQ and its requester in the source FI. The destination side is the
flow's entry in the egress credit scheduler and the resequencer.

Entries
-------

The four addressed entries of the protocol are laid out in the section on
control entries. This section gives their meaning. All counts are cumulative within
a session, and a session starts every count at zero.

.. list-table:: Addressed entry fields used by the protocol
   :header-rows: 1

   * - Entry
     - Direction
     - Field
     - Meaning
   * - REQUEST
     - source to destination
     - ``req_total``
     - Cells requested in this session. It only ever stops at a segment end.
   * -
     -
     - ``seg_end``
     - The oldest segment end above the grant total the source has seen,
       or ``req_total`` if no requested segment ends above it
   * - STATUS
     - source to destination
     - ``ret_total``
     - Credits returned unused in this session
   * -
     -
     - ``next_seq``
     - The sequence number the source will stamp next on this flow
   * - GRANT
     - destination to source
     - ``grant_total``
     - Cells granted in this session. It always stops at a ``seg_end`` or a
       ``req_total`` that the destination received.
   * - DISCARD
     - source to destination
     - ``seq_a``, ``seq_b``, ``b_valid``
     - One or two sequence numbers of cells discarded from the plane queue of
       a link that went down. Sent once and never refreshed.
   * - DISCARD, multicast
     - source to every FI
     - ``mcast``, ``plane``, ``seq_first``, ``seq_cut``
     - A multicast segment of the entry's class cut at a plane link of the
       source that went down: its first sequence number and the first number
       discarded (Multicast in the VOQ scheduling and spraying chapter). Sent
       once and never refreshed.

A receiver takes a 14-bit count only if it is ahead of the last value it took
by 1 to 8,191, and takes each field of an entry on its own. A 12-bit
``next_seq`` is taken only if it is ahead by 1 to 2,047. Values that are not
ahead are stale and are ignored.

Session flags
^^^^^^^^^^^^^

The three flag bits of every addressed entry carry the session state of the
sender toward the receiver.

.. list-table:: Flags (``flags``, bits 36:34 of the entry)
   :header-rows: 1

   * - Bit
     - Name
     - Meaning
   * - 0
     - ``SYNC``
     - The entry is a session entry. Without ``UP`` the sender has no session
       with the receiver and is asking for one; with ``ACK`` and ``UP`` it is
       an answer from a session that is UP (see `Sessions`_). The payload is
       zero and is ignored.
   * - 1
     - ``ACK``
     - With ``SYNC`` only: the sender has received a ``SYNC`` entry from the
       receiver since its own ``SYNC`` phase began
   * - 2
     - ``UP``
     - With ``SYNC`` and ``ACK``: the sender's session with the receiver is
       UP, and the entry is an answer (see `Sessions`_). Zero on every other
       entry, and a receiver ignores it there.

A session entry is a STATUS entry for class 0 with ``SYNC`` set. Every other
entry has all three flags clear, and a receiver drops an entry that is not a
session entry but has ``SYNC`` or ``ACK`` set.

Normal operation
----------------

Requests
^^^^^^^^

The VOQ of a flow holds whole segments, and a segment always ends at a packet
end. The requester advances ``req_total`` one whole segment at a time, and
only while ``req_total`` minus the grant total it has seen stays within
``REQUEST_WINDOW``. It refreshes the REQUEST entry of each flow with the
current ``req_total`` and ``seg_end``.

``REQUEST_WINDOW`` must lie between these bounds:

* at least the longest segment the packer can build, which is ``SEG_LEN`` +
  38 cells for 9,216-byte packets,
* at most the pool, ``SOURCE_CAP``, ``TOTAL_LIMIT`` and every
  ``CLASS_LIMIT``, so that the largest grant the destination may have to make
  fits once its egress has drained. With fewer plane links UP the pool is
  smaller, and a segment above it waits until links come back.

Grants
^^^^^^

The destination grants to a flow by moving its ``grant_total`` up to the
``seg_end`` or the ``req_total`` it last took, never to any other value. The
grant unit is the difference from the current ``grant_total``, which the
request window bounds. A grant is made only if, after it,

* credits outstanding in all stay within the pool,
* credits outstanding plus unicast cells in the egress buffer stay within
  ``TOTAL_LIMIT``, and within ``CLASS_LIMIT`` for the class,
* the flow's credits outstanding stay within ``SOURCE_CAP``.

Credits outstanding for a flow are ``grant_total`` minus cells received,
minus cells declared lost, minus ``ret_total``. A credit ends when its cell is
written into the egress buffer, when the cell is declared lost, or when it is
returned. Cells waiting in the egress buffer for order or for the rest of
their packet count against the total and class limits only.

Because every grant covers whole segments, every packet that has a cell in
the egress buffer has all its other cells granted, and the egress buffer
always drains. If a grant could stop inside a segment, the limits could fill
with partial packets whose remaining cells can never be granted (see
`Counterexample tests`_).

The pool is ``CREDIT_POOL`` cells for each of the destination's own plane
links that is UP, so the reset value of 44 gives 352 cells with all eight
links UP. This keeps a PE from holding more than its share of any
destination's credit when a plane fails. The pool follows the link state
within 3 cycles. Credit outstanding above a pool that has shrunk is not
reclaimed. It ends as usual, and no grant is made until the credits
outstanding plus the grant fit the smaller pool.

``SOURCE_CAP`` bounds the credit that one flow can hold, so that a flow whose
source keeps its credit unsent (behind its own strict-priority traffic, for
example) leaves part of the pool to the other flows until ``GRANT_LIFETIME``
returns it. The cap must not hold a flow below its share. A flow's rate is
its credits outstanding over the credit lifetime, and the pool is sized to
cover the lifetime at the destination's full drain rate (352 credits for 382
cycles at 0.92 cells a cycle), so a flow that is to receive a share ``s`` of
its destination needs ``s`` times the pool in credits outstanding. A grant
covers a whole segment and is made only when it fits under the cap, so a
capped flow's credits outstanding stay up to one segment below the cap. The
cap must therefore be at least ``s`` times the pool plus the longest segment
(``SEG_LEN`` + 38 cells, 54 at the reset ``SEG_LEN``). No order of grants can
make up for a smaller cap, because the cap, not the scheduler, then bounds
the flow's rate.

The weight-4 source of the fairness target is to receive half of its
destination, 176 of the 352 credits, and needs a cap of at least 230. The
reset value is 264, three quarters of the pool with eight links UP. It covers
a share of up to 0.59 and keeps 88 credits out of the reach of any one flow.
With fewer links UP the pool and every flow's need shrink together, so the
reset cap covers the same shares at every link count. With six links or fewer
UP the pool is no larger than the reset cap, and a flow that keeps its
credit unsent can then hold the whole pool until it is returned. If you give one flow a
larger share, or raise ``CREDIT_POOL``, raise ``SOURCE_CAP`` to ``s`` times
the pool plus the longest segment, at most the pool.

Blocking
^^^^^^^^

The smallest grant a flow can take is up to ``seg_end`` when that is ahead
of ``grant_total``, else up to ``req_total``. When the smallest grant does not
fit, what the flow does depends on what stops it:

.. list-table::
   :header-rows: 1

   * - Stopped by
     - Effect
     - The flow is checked again on
   * - Its own ``SOURCE_CAP``
     - The flow is passed over and keeps its deficit
     - a credit of its own that ends or is returned
   * - A static limit: the smallest grant is above the pool, ``TOTAL_LIMIT``,
       its ``CLASS_LIMIT`` or ``SOURCE_CAP``
     - The flow is passed over and keeps its deficit
     - a change of the limits
   * - The room under its ``CLASS_LIMIT``
     - The flow holds its class. No other flow of the class is granted until
       it is.
     - class room for its smallest grant
   * - The room in the pool or under ``TOTAL_LIMIT``
     - The flow holds the destination. No other flow is granted until it is.
     - every few cycles

A flow stopped by its own cap, a static limit or its class room is parked,
and it is also checked again on a REQUEST entry that moves its counts, a
flush of its source, and a change of ``CREDIT_POOL``, ``TOTAL_LIMIT``,
``SOURCE_CAP``, a ``CLASS_LIMIT`` or the UP links. The flow that holds the
destination is the only one picked and is checked again every few cycles. A
flow that is stopped by both its own cap and shared room is passed over. A
holder that has been granted cannot take a hold again for 8 cycles, so a
hold passes in turn among the flows that wait for it. Because a flow holds only the limit that
stops it, a flow waiting for its class's room stops only its own class, and
no class ever waits on another class's limit. A long segment is not starved
by short ones, because no other grant can take the room it waits for.

A parked flow is back in the pick within two cycles after the event that
wakes it reaches the scheduler, and a credit end reaches it three cycles after
it arrives. When nothing else is waiting and the GRANT entries are taken as
they come, the GRANT entry of a flow that a raised limit or a link that comes
UP lets through leaves within 24 cycles of the change.

Classes 7 and 6 are served first, 7 before 6. A flow that holds the
destination is granted before any other flow, whatever its class, so a
strict flow waits at most for the segment of that one flow. A strict flow
whose ``seg_end`` is not ahead of its grant total and whose ``req_total`` is
above a static limit waits for its next REQUEST entry, holding its class or
the destination by the room its ``req_total`` does not fit.

Classes 0 to 5 share what the strict classes leave by deficit round robin
over their flows, with the source weights of table 2. In each round every
flow with a request receives a quantum of 16 cells times its weight, and it
is granted while its deficit is positive. A flow is granted its whole request
only when its deficit covers it, and otherwise only up to ``seg_end``, so a
grant exceeds the deficit by less than one segment and the excess is carried
into later rounds as a debt. A flow whose request exceeds its deficit while
its ``seg_end`` is not ahead of its grant total receives its quantum and
waits for the next round. A round ends when no flow of it is left to check.
Parked flows and the flows of a class that one of them holds are not waited
for, and no round ends while a flow holds the destination. A parked flow keeps
its deficit and the one quantum of the round it was parked in, and takes no
further quantum until it is checked, so its deficit stays below its largest
request plus one quantum. The shares therefore follow the weights among the
flows that are not held by their own cap. A flow held by its cap receives
what its credits outstanding carry, which falls short of its share only when
``SOURCE_CAP`` is below the need given under `Grants`_.

Sending and the grant lifetime
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The source sends exactly the granted cells, in queue order, and stamps each
with the flow's next sequence number. It refreshes the STATUS entry of each
flow with ``ret_total`` and ``next_seq``.

A segment whose first cell has been sent is always sent whole. Granted
segments that have not started and stay unused for ``GRANT_LIFETIME`` cycles
are returned: ``ret_total`` grows by their cells, and the segments count as
unrequested again, to be requested anew. A source returns credit only when
``req_total`` equals the grant total it has seen. At that point the
destination has granted everything it was asked for, so no grant can be on its
way that would be applied to the wrong cells once the returned segments move
back in the queue. While it holds expired credit the source requests nothing
more for that flow.

Resequencing
^^^^^^^^^^^^

For each flow the resequencer keeps the expected sequence number ``E``, the
last ``next_seq`` taken (``N``), a list of waiting cells per plane and the
discard numbers it has stored. Each plane delivers a flow's cells in the
order they were stamped. A cell whose number is 0 to ``TOTAL_LIMIT`` - 1
ahead of ``E`` is written into the egress buffer and ends its credit. Any
other cell is late, repeated or unknown, and is dropped and counted. Note
that the window is the total limit and not the source cap, because a flow's
credit ends at the write and the source may be granted more while earlier
cells still wait for ``E``. The cell numbered ``E`` is released from the head
of whichever list holds it.

A flow is blocked on ``E`` when ``N`` is ahead of ``E`` and no list has ``E``
at its head. A blocked flow records the time it became blocked, and the
record restarts every time ``E`` changes.

Loss declaration
^^^^^^^^^^^^^^^^

A blocked flow declares ``E`` lost when one of these holds:

#. A DISCARD entry named ``E``.
#. Every plane's list holds a cell, so every plane has passed ``E``. This
   rule is used only while every plane link of the destination has been UP
   for at least ``LOSS_TIMEOUT`` cycles.
#. The flow has been blocked on ``E`` for ``LOSS_TIMEOUT`` cycles.

Nothing is declared lost unless it is below ``N``, so a cell that the source
still holds granted is never taken for lost. Declaring a cell lost ends its
credit, advances ``E``, discards the packet that the cell belongs to and
every following cell until the next packet start.

The destination takes a discard number ``q`` when ``q`` is 0 to
``TOTAL_LIMIT`` - 1 ahead of ``E``, ignores it when it is behind, and counts
an error otherwise. It stores at least two per flow and may drop others, in
which case the loss waits for rule 2 or 3.

Timing bounds
^^^^^^^^^^^^^

The rules rely on a bound on transit. Let ``T`` be the longest time a unicast
cell can take from being stamped to arriving or being dropped, or an
addressed entry from being sent to arriving or being dropped, with every queue
on the way full. ``T`` is a property of the fabric's configuration, and you
must keep the following relations.

.. list-table::
   :header-rows: 1

   * - Setting
     - Bound
     - What breaks otherwise
   * - ``LOSS_TIMEOUT``
     - greater than ``T``
     - An intact cell is declared lost.
   * - ``QUIET_TIME``
     - greater than ``2 * T``
     - A session takes a late acknowledgement of an older session and mixes
       the counts of two sessions.
   * - Settle time, ``QUIET_TIME`` / 2
     - greater than ``T``
     - A late session entry tears down a session that has just come up.
   * - Reclaim time, ``QUIET_TIME``
     - greater than ``T``
     - Reclaimed credit is granted again while old cells are still in flight.
   * - Links held DOWN after reset
     - at least ``2 * QUIET_TIME`` (reset value)
     - Peers do not drop the session, and the old cells of a peer arrive
       while the reset FI grants its full pool to others.

The last row assumes that REACH entries show a change of a PE link at every
FI within ``QUIET_TIME``, which holds while ``QUIET_TIME`` is greater than
``REFRESH`` plus ``T``.

The loss timeout and the grant lifetime are set from the refresh interval:
``LOSS_TIMEOUT`` resets to ``REFRESH`` and ``GRANT_LIFETIME`` to half of it.
Each ends a credit that nothing else will end, and the entry that tells the
destination about it (the STATUS entry with ``next_seq`` or ``ret_total``) may
be lost once and come only with the next refresh. So the credit of a lost cell
is back in the pool within ``REFRESH`` plus ``LOSS_TIMEOUT`` plus two loss
sweeps, and that of an unused grant within ``GRANT_LIFETIME`` plus two grant
sweeps plus ``REFRESH``, both within two refresh intervals and two sweeps at
the reset values. If you change ``REFRESH``, change the two timeouts with it,
and keep ``LOSS_TIMEOUT`` above ``T``.

Sessions
--------

Each FI keeps one session state for every other FI. It covers both
directions and every class of the flows between the two. The states are
QUIET, SYNC and UP.

.. list-table:: Session states
   :header-rows: 1

   * - State
     - Sends to the peer
     - Takes from the peer
   * - QUIET, for ``QUIET_TIME`` cycles
     - Nothing
     - Nothing. Every entry and cell is dropped.
   * - SYNC
     - Session entries, refreshed, with ``ACK`` set once it has received a
       session entry from the peer in this state
     - Session entries. Other entries are dropped, and so are cells.
   * - UP
     - Every entry of the protocol, and cells
     - Every entry and cell

A session goes from SYNC to UP when it receives a session entry with ``ACK``
set, or when it receives any other entry after it has received a session
entry in this SYNC phase. The second way is needed because the peer may
already be UP and no longer sends session entries.

In SYNC a session entry is sent on entering the state, at once after each
session entry received from the peer, and then every ``REFRESH`` cycles.

A session entry with ``SYNC``, ``ACK`` and ``UP`` set is an answer. A session
that is UP answers every session entry with ``ACK`` that is not an answer, at
any time, by one answer at the next entry slot it gets. A session that comes
UP on such an entry answers that entry as well, so a handshake ends one round
trip after the first entry with ``ACK`` arrives. A session in SYNC comes UP on
an answer as on any session entry with ``ACK``, and a session that is UP
ignores answers. Answers are never answered, so two sessions that are both UP
send each other no session entries.

Without the answers a peer that sees no other entry from this FI, because no
flow between the two carries traffic in that direction, would stay in SYNC.
An answer cannot open a newer session of the peer, because the peer spends
``QUIET_TIME`` in QUIET after a reset or a flush, and an answer arrives at
most ``2 * T`` after the entry it answers was sent.

Once a session is UP and its peer is reachable, the peer's session comes UP
within ``REFRESH`` + ``2 * T`` cycles, plus up to ``NUM_FI`` cycles in which
the answer waits for its turn among the peers, and ``REFRESH`` more for each
of the peer's entries or answers that is lost. A peer still in SYNC has sent
an entry with ``ACK``, because this session came UP on one, and it repeats
that entry every ``REFRESH`` cycles until an answer arrives. The bound does
not depend on the settle time, so it holds for every ``QUIET_TIME`` and
``REFRESH`` that the timing table allows.

For the first ``QUIET_TIME`` / 2 cycles after it comes up (the settle time) a
session ignores session entries without ``ACK``. After that, a session entry without ``ACK``
means that the peer has started a new session, and the session flushes. A
session entry with ``ACK`` never flushes a session that is UP.

Flush
^^^^^

A flush drops everything the FI holds for the session with that peer and
enters QUIET. A flush happens when:

* the FI is reset, for every peer at once,
* a session that is UP receives a session entry without ``ACK`` after its
  settle time,
* the peer has been unreachable for ``QUIET_TIME`` cycles while the session is
  UP. The peer is unreachable when, on every plane, the FI's own link is not
  UP or the REACH entries of that plane show the peer's link DOWN. The timer
  restarts as soon as the peer is reachable again. This is how the credit
  held by a peer that died is reclaimed.

The session times are counted in ticks of ``QUIET_TIME`` / 16 + 1 cycles
(integer division), and a time that starts between two ticks waits one tick
more. The quiet time and the reclaim time therefore last from ``QUIET_TIME``
to ``QUIET_TIME`` + ``QUIET_TIME`` / 16 + 24 cycles, and the settle time from
``QUIET_TIME`` / 2 to ``QUIET_TIME`` / 2 + ``QUIET_TIME`` / 16 + 24 cycles,
counting the registers on the way. Every bound in the timing table is a lower
bound, so the longer times keep it. The quiet time after a flush is counted
from the cycle in which the last unit took the flush.

An FI also stays in a session with itself, since its own flows cross the
planes as every other flow does.

.. list-table:: What a flush clears
   :header-rows: 1

   * - Side
     - Cleared
     - Kept
   * - Destination (flows from the peer)
     - Request, grant and return totals, ``N``, ``E``, stored discards and
       blocked timers. Waiting cells and open packets are freed. Credits
       outstanding are released to the pool and limits.
     - Complete packets already queued for a host port
   * - Source (flows to the peer)
     - Request, grant and return totals, sequence numbers and credit balance
     - Every cell not yet sent, which is requested again in the next
       session. Cells already stamped still leave their plane queues and are
       dropped at the peer.

A reset clears the source's queues as well.

The source keeps the rest of a segment whose first cells were sent and sends
it in the next session, where it arrives as the continuation of a packet
whose start the destination never received. The destination discards those
cells up to the next packet start, as it does after any loss, and their
credit ends as for any cell written into the egress buffer. The source does
not drop them itself because the VOQ buffer has one release port, used by
the plane links, and a second one for a case that costs at most one segment
per flow and flush is not worth its area.

The steps that were requested and not sent are requested again at once in
the next session, so the first request total of a flow after a flush may be
ahead of the grant total by more than ``REQUEST_WINDOW``, by at most the
credit balance the flow held when it was flushed. Every step is still within
the window, and the destination grants up to the oldest step end when the
whole request does not fit, so the largest grant unit stays within the
bounds of the window.

The units are flushed one peer at a time. The egress takes the flush first,
and the credit scheduler takes it only after that, so no credit end of the
old session reaches the credit scheduler after it has released that credit.
The VOQ scheduler queues its flush behind the grant entries it has already
taken, and every later grant entry of the peer is dropped at the hub.

After a reset an FI keeps every plane link DOWN for twice the reset value of
``QUIET_TIME``, 16,384 cycles, and longer if the initialization sweep takes
longer. The hold-down does not follow a value written to ``QUIET_TIME``, so
software that raises ``QUIET_TIME`` above its reset value in any FI loses
this guarantee.
Every peer therefore sees it unreachable for the reclaim time and flushes
before any of its old cells could arrive while the reset FI grants credit to
others.

Example
^^^^^^^

FI 5 resets while FI 2 holds 40 granted credits toward it and has 12 cells on
their way.

#. FI 5 keeps its links DOWN. The PEs drop the cells queued for it.
#. After ``QUIET_TIME`` cycles of FI 5 unreachable, FI 2 flushes its session
   with FI 5. Its 40 credits are gone with the session, and it enters QUIET.
#. FI 5's links come up. It is in QUIET or SYNC with every peer, and sends
   session entries once its own quiet time has passed.
#. FI 2 leaves QUIET and sends session entries. Each side sets ``ACK`` once it
   has received the other's, and each goes UP on an entry with ``ACK`` set.
#. FI 2 requests its queued segments from zero. FI 5 grants them and
   expects sequence number 0.

Credit scheduler pipeline
-------------------------

The egress credit scheduler decides at most one grant per cycle in three
stages. Every table has exactly one writer, so no two agents write a table
entry in one cycle.

.. list-table:: Tables (one entry per source FI and class)
   :header-rows: 1

   * - Table
     - Holds
     - Written by
   * - Request
     - ``req_total``, ``seg_end``
     - Request port
   * - Grant
     - ``grant_total``, DWRR deficit
     - Scheduler stage 3
   * - Resolve
     - Cells received plus cells declared lost
     - Resolve port (egress buffer writes and loss declarations)
   * - Return
     - ``ret_total``
     - Status port

Flops hold a ``want`` bit per flow, the session gate per peer, and the pool,
total and class counters. Each port is a two-stage read-modify-write: it reads
its table in the first cycle and writes it in the second, and a second
operation on the same flow in the next cycle takes the value from the second
stage instead of the table.

.. list-table:: Scheduler stages
   :header-rows: 1

   * - Stage
     - Work
   * - 1 Select
     - The arbiter picks a flow with ``want`` set whose session is open and
       which is not in stage 2 or 3. It reads all four tables. The operation
       is marked stale if the request port writes that flow in this cycle.
   * - 2 Decide
     - It takes ``seg_end``, else ``req_total``, if that is ahead of
       ``grant_total`` and the unit fits the pool and limit counters and the
       source cap. It checks the session gate again. A grant is added to the
       pool and limit counters at once. The operation is marked stale if the
       request port writes the flow in this cycle.
   * - 3 Write
     - It writes the grant table and sends the GRANT entry. It clears
       ``want`` if the grant reached the ``req_total`` read in stage 1, unless
       the operation is stale or the request port writes the flow in this
       cycle.

The pool counter takes, in one adder each cycle, the grant decided in stage 2
and the decrements that the resolve and status ports write in that cycle.
Because a grant is counted in stage 2, the next decision sees it and needs no
bypass. A stale read of the resolve or return table only makes credits
outstanding look larger, which is safe.

A flush of a session closes the gate first, so the ports drop that peer's
entries and cells from then on. In the FI the gate is the session state
itself: the entry hub passes an entry of the peer only while its session is
UP, and the egress drops the peer's cells while its bit of
``session_egress_source_open`` is clear. For each flow of the peer a flush operation
then enters stage 1 ahead of any grant, but only once no port stage and no
scheduler stage holds the flow, so the counts it reads are final. Stage 2
subtracts the flow's credits outstanding from the counters, stage 3 zeroes the
grant table, and zero operations then pass through each port. The gate opens
again when every table of the flow is zero.

The three rules that keep this correct are the same-flow exclusion in stage
1, the gate check in stage 2, and the stale mark that keeps ``want`` set.
`Model checks`_ lists the faults that appear without each of them.

Model checks
------------

Two Murphi models check the protocol and the pipeline. ``make model`` runs
``model/run.sh``, which builds each model with Rumur on one core, runs it, and
prints the states explored and the verdict. It fails if Rumur is missing, if a
model does not finish within 300 s, if a model finds an error, or if a copy
with a deliberate bug is not caught.

Message model
^^^^^^^^^^^^^

``model/credit_proto.m`` models up to two sources, one destination and up to
two planes, at the smallest sizes at which requests collide. A source and the
destination each run the session state machine for their pair, with the
``UP`` flag and the answers of an UP session. An answer is sent in the step
that takes the entry it answers, and is lost when both session entry slots
toward the peer are taken. In some configurations the destination also has a
competing flow, which takes whatever pool credit is left.

.. list-table:: Model sizes
   :header-rows: 1

   * - Item
     - Model
   * - Credit pool, source cap, request window
     - 2 cells each
   * - Total limit
     - 3 cells
   * - Segments
     - 1 or 2 cells, one packet each
   * - Counts and sequence numbers
     - 4 bits. The first session starts at 14 so both wrap.
   * - Plane queue toward the destination
     - 2 cells per source and plane
   * - Entries in flight
     - One of each kind per direction, two session entries
   * - Time
     - In ticks. A cell or entry crosses at most one tick (``T``), the loss
       timeout is 2, the quiet time 3, the settle time 2, the reclaim time 2
       and the reset hold-down 3.

Every entry may be lost at any time, a later entry may overtake an earlier one
of another kind, and a source may refresh an entry at any time. A cell may be
dropped on a plane, and a plane link of a source may go down, which discards
the cells in its queue and sends a DISCARD entry. A source may return unused
credit at any time the rules allow, which covers every grant lifetime. A
message that the receiver's state does not allow is an error: a grant beyond
the request or inside a segment, a request beyond the window, a return of more
than is outstanding, a ``next_seq`` or discard beyond the credit of the flow,
and a cell outside the window, repeated, out of plane order or without credit.

The model checks these properties in every state:

* the pool and the total limit are never exceeded,
* the cells that can still reach the destination, of any session, never
  exceed the pool,
* per flow, credits outstanding at the destination equal grants on their way
  plus unused credit at the source plus cells on their way or lost and not
  yet declared plus returns on their way,
* no entry or cell of one session is taken by another, and neither end pairs
  one session with two,
* no intact cell is declared lost, and nothing is declared lost that was not
  sent,
* cells are released in order, and a packet is never joined across a loss,
* as liveness, from every state both sessions of a flow whose source has not
  died can come UP again,
* and, as liveness, from every state the fabric can reach a state where every
  queued segment has been delivered or declared lost, every credit has come
  back and the egress has drained.

Each configuration of the one model file switches some features off to stay
within the time limit. The times are wall-clock times of one run of ``make
model`` on one core, including Rumur's liveness phase, with compilation
(about half a minute per configuration) not counted. A whole ``make model``
run, with the deliberate bugs below, took 1,324 s while other jobs shared the
machine's eight cores.

.. list-table:: Message model runs (``make model``)
   :header-rows: 1

   * - Run
     - Covers
     - States
     - Time
   * - ``pool``
     - Two sources with two segments each colliding on the pool and limit.
       Untimed, no loss.
     - 273,544
     - 26 s
   * - ``pool_return``
     - Two sources, one segment each, with a grant return
     - 7,899
     - 1 s
   * - ``segments``
     - One source with three segments, two returns, and entries refreshed at
       any time so stale values arrive late
     - 514,986
     - 27 s
   * - ``loss``
     - One source on two planes with cell loss, a link going down with its
       DISCARD entry, the loss timeout, a return, and a competing flow
     - 262,553
     - 17 s
   * - ``restart``
     - One source, one segment, reset of the source and of the destination,
       session entries and counts with bounded delay
     - 2,718,755
     - 183 s
   * - ``dst_reset``
     - Reset of the destination with a competing flow
     - 1,201,500
     - 72 s
   * - ``reclaim``
     - A link outage, and a source that dies holding credit, with a
       competing flow
     - 1,965,868
     - 121 s
   * - ``answer``
     - As ``restart``, but every entry other than a session entry is sent
       only when it carries news, so an UP end whose peer is in SYNC has
       nothing but answers to send it
     - 89,794
     - 4 s

Pipeline model
^^^^^^^^^^^^^^

``model/credit_pipe.m`` is the scheduler pipeline above, cycle by cycle, with
all four tables, the ``want`` bits, the session gates, the counters, the three
port stages and the three scheduler stages, and no other stalls or bypasses.
One rule is one clock cycle. Its inputs are a request entry, a cell written
into the egress buffer, a return, a host drain, a session flush and the flow
the arbiter picks, any of them in the same cycle. It has two flows, 3-bit
counts, a pool of 2, a total limit of 3, a source cap of 2, a window of 2,
segments of 1 or 2 cells, three requests and one flush per run.

It checks that the pool counter equals the credit really outstanding plus the
decrements on their way, that it never drops below the credit outstanding or
below zero, that the grant, resolve and return tables match what was decided
and received, that every grant stops at a requested segment end and is
decided on the current grant total, and that no flow with an ungranted
request has ``want`` clear. As liveness, every request can be granted. The
run (``make model``) explores 197,493 states in 74 s.

Deliberate bugs
^^^^^^^^^^^^^^^

``model/run.sh`` also applies each of these deliberate test bugs to a copy of
a model and expects the named check to fail. They show that each check can
fail. None of them is in the models themselves.

.. list-table::
   :header-rows: 1

   * - Run
     - Bug
     - Caught by
   * - ``bug_split_grant``
     - The destination grants one cell at a time
     - ``grant ends inside a segment``
   * - ``bug_split_deadlock``
     - As above, the source accepts it, total limit 2
     - liveness
   * - ``bug_block_timer``
     - The blocked timer is not restarted when ``E`` advances
     - ``intact cell declared lost``
   * - ``bug_short_timeout``
     - Loss timeout equal to ``T``
     - ``intact cell declared lost``
   * - ``bug_loss_unsent``
     - Loss declared without ``N`` ahead of ``E``
     - ``cell declared lost that was never lost``
   * - ``bug_early_return``
     - Credit returned while requests are outstanding
     - ``grant ends inside a segment``
   * - ``bug_short_quiet``
     - Quiet time equal to ``2 * T``
     - ``destination took entries of two source sessions``
   * - ``bug_no_entry_up``
     - SYNC goes UP only on an entry with ``ACK``, and UP ends do not answer
     - liveness
   * - ``bug_no_answer``
     - UP ends do not answer
     - liveness (``sessions come up``)
   * - ``bug_short_hold``
     - Reset hold-down shorter than the reclaim time
     - ``cells in flight never exceed the pool``
   * - ``bug_short_reclaim``
     - Reclaim time equal to ``T``
     - ``cells in flight never exceed the pool``
   * - ``bug_no_reclaim``
     - An unreachable source is never reclaimed
     - liveness
   * - ``bug_same_flow``
     - Stage 1 may pick a flow that is in stage 2 or 3
     - ``decision on a stale grant total``
   * - ``bug_no_forward``
     - The resolve port does not forward from its second stage
     - ``resolve and return tables exact``
   * - ``bug_want_cleared``
     - Stage 3 clears ``want`` without the stale mark
     - ``no request left without want``
   * - ``bug_no_gate_check``
     - Stage 2 does not check the session gate again
     - ``pool counter exact``
   * - ``bug_flush_no_wait``
     - A flush does not wait for the ports
     - ``pool counter below zero``

In ``bug_no_answer`` Rumur reaches, after 12 steps of the ``answer`` run, a
source in SYNC that has seen the destination's session entry and a
destination in SYNC that has seen none of the source's. Every entry the
source sends carries ``ACK``, so the destination comes UP on the first of
them without ever sending ``ACK``, and the source stays in SYNC.

What the models leave out
^^^^^^^^^^^^^^^^^^^^^^^^^

* One class. Classes share only the pool and limits, which a second source or
  the competing flow exercises. Strict priority and DWRR fairness, and the
  rule that a class waits for a long unit, are not checked, because
  reachability of a good state does not show the absence of starvation.
* Data in one direction. The session state covers both directions of a pair,
  and the reverse flows are symmetric.
* Failures of a destination's own plane links, other than a whole FI going
  down. The restriction on loss rule 2 is not checked.
* Reachability is exact in the model, with its lag folded into the reclaim
  time. Lost REACH entries are not modelled.
* Multicast.
* The refresh interval. An end in SYNC sends session entries at any time, so
  the bound on the time for a peer to come UP is not checked, and an answer
  that waits for its entry slot is not modelled. Nothing checks that two UP
  sessions stay silent.
* The models use no more than one reset of each FI, one link failure, one
  death, and a few segments per run, as the table of runs gives.
* The pipeline model leaves out the DWRR deficit (written only by stage 3, so
  the same-flow exclusion covers it), class limits, and loss declarations,
  which use the resolve port exactly as cells do.

Counterexample tests
--------------------

The models found these faults on the way to the rules above. Each is written
as a directed test for the fabric testbench, or for a unit testbench where it
says so.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
     - Status
   * - Blocked timer restart
     - FI 0 sends cells ``n`` and ``n + 1`` of one flow on two planes. The
       link model drops ``n`` and holds ``n + 1`` for ``LOSS_TIMEOUT`` - 100
       cycles.
     - ``n`` is declared lost once. ``n + 1`` is delivered and is not declared
       lost.
     - ``fabric_cex_block_timer`` and ``fabric_cex_block_timer_late`` pass
       in both simulators. The egress declares a loss by timeout only with
       a later cell present, so the tests send a cell ``n + 2`` right behind
       ``n + 1``, and ``n + 1`` leaves 1,000 cycles after ``n``. With the
       hold above, ``n + 1`` still arrives before ``n`` is declared lost, and
       the wait on ``n + 1`` is not reached. The late form holds ``n + 1``
       for 6,144 cycles, 200 cycles after ``n``, and it arrives about 2,000
       cycles after the loss of ``n`` and is delivered.
   * - Reorder window is the total limit
     - FI 0 sends a flow at full rate. The link model holds one cell for 2,000
       cycles while the rest arrive.
     - Every cell up to ``TOTAL_LIMIT`` - 1 ahead of the held one is
       accepted, no cell is dropped as out of window, and the packets come
       out in order.
     - ``fabric_cex_reorder_window`` passes in both simulators. One host
       port sends
       the flow, and the later cells of the flow on the held cell's plane
       wait behind it. The other planes carried cells up to 482 ahead of
       the held one, and every packet arrived in order.
   * - Double restart within the quiet time
     - Set ``QUIET_TIME`` just above twice the transit bound of the link
       models. Reset FI 1. When its session with FI 0 comes up, reset FI 1
       again within 200 cycles, while the link model delays FI 0's session
       entries by the transit bound.
     - FI 0 and FI 1 end up UP in one session. No grant beyond a request or
       inside a segment is seen, credit is conserved and traffic resumes.
     - ``fabric_cex_double_restart`` passes in both simulators, with
       ``QUIET_TIME`` 2,400 for a transit bound of 1,150 cycles (a session
       entry delay of 1,000 and 150 for the rest of the path). The second
       reset came 100 cycles after FI 1 first sent FI 0 an entry of an UP
       session, and all 589 GRANT totals seen were requested totals or
       segment ends.
   * - Whole-segment grants under a full limit
     - ``CREDIT_POOL`` 64, ``TOTAL_LIMIT`` 64, ``REQUEST_WINDOW`` 64,
       ``SEG_LEN`` 1. Four FIs send 9,216-byte packets in one class to FI 0,
       whose egress ports hold ``tready`` low for 5,000 cycles.
     - Every GRANT entry stops at a ``seg_end`` or ``req_total`` FI 0
       received, no packet waits for a cell that cannot be granted, and every
       packet is delivered after ``tready`` rises.
     - ``fabric_cex_whole_segment`` passes in both simulators. Exactly one
       39-cell segment reached FI 0 while ``tready`` was low, and every
       GRANT total was a requested total or segment end.
   * - Reset hold-down
     - FI 2 holds grants from FI 0 with cells in flight. Reset FI 0 in
       mid-traffic.
     - FI 0's links stay DOWN for at least twice ``QUIET_TIME``. FI 2 flushes
       its session before FI 0's links come up. Cells in flight toward FI 0
       never exceed ``CREDIT_POOL``.
     - ``fabric_cex_reset_hold_down`` passes in both simulators. FI 0's
       first HELLO out of DOWN came 16,403 cycles after reset, FI 2 flushed
       at least 7,100 cycles before that, and at most 205 cells were in
       flight toward FI 0. The session testbench also checks that the
       hold-down lasts 16,384 cycles from reset (``fi_session_handshake``),
       passes in both simulators.
   * - Reclaim timer restart
     - Take all links of FI 3 down for ``QUIET_TIME`` / 2 cycles, bring them
       up, and 100 cycles later take them down for good, with a cell of FI 3
       in flight to FI 0.
     - FI 0 reclaims FI 3's credit ``QUIET_TIME`` cycles after the second
       outage began, not earlier, and cells in flight toward FI 0 never exceed
       ``CREDIT_POOL``.
     - ``fabric_cex_reclaim_restart`` passes in both simulators. FI 3 holds
       FI 0's whole pool,
       and FI 0's other sources get no credit until ``QUIET_TIME`` after the
       second outage and full rate after the reclaim time. The session
       testbench
       takes peer 3 out of reach on every plane in the same pattern and
       checks that the flush comes ``QUIET_TIME`` to ``QUIET_TIME`` +
       ``QUIET_TIME`` / 16 + 24 cycles after the second outage began
       (``fi_session_reclaim``), passes in both simulators.
   * - Grant after a flush (credit scheduler testbench)
     - Flush a source's session in the cycle after stage 1 picked one of its
       flows.
     - No GRANT entry leaves for that source after the flush, and the pool
       counter returns to zero when all traffic has drained.
     - ``fi_credit_flush_after_pick``, passes in both simulators
