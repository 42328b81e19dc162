VOQ scheduling and spraying
===========================

This chapter says how an FI requests credit, issues cells from its VOQs and
spreads them over its planes. It completes the credit protocol chapter on the
source side. A VOQ is a destination FI and class, numbered ``8 * destination +
class``.

Requests
--------

The cells of a VOQ that have not been requested are kept as request steps. A
step is one or more whole consecutive segments of the VOQ whose total stays
within ``STEP_LIMIT`` cells (a build parameter, 32 by default). A segment
longer than ``STEP_LIMIT`` is a step of its own. A new segment joins the last
unrequested step when the total stays within the limit, and otherwise starts a
new step.

The FI requests the next step, raising its request total R by the step's
size, when either of these holds, with G the grant total it has taken:

* R - G plus the step is at most ``REQUEST_WINDOW``,
* R equals G.

At most eight steps of a VOQ may be requested and not yet fully issued or
returned. Cells returned by a grant's lifetime are requested first, as one
step of their own.

A REQUEST entry carries R and E, where E is the end of the oldest requested
step above G, or R when there is none. Both are segment ends until a grant is
returned, so a destination that grants up to E or up to R always grants whole
segments. A grant total is taken when it is ahead of G by 1 to 8,191 and not
ahead of R. Any other grant total, and any GRANT entry whose destination field
is not this FI, is ignored.

Issue
-----

A unicast cell is issued only while its VOQ's credit balance (granted, not yet
issued or returned) covers it, and only when ``room`` from the spray holds for
its destination in the cycle of issue. Multicast queues take part in their
class without credit and issue only with the spray's consent.

At most one cell is picked per data slot. Classes 7 and 6 are served first, 7
before 6. Classes 0 to 5 share the remaining slots by ``SCHED_WEIGHT``: while
they stay eligible, class ``c`` receives ``SCHED_WEIGHT[c]`` picks in each round,
with a weight of zero counted as one. Within a class the destinations and the
class's multicast queue are served in round robin. A pick whose VOQ turns out
to have no credit or no room by the time it issues is dropped, and its slot is
lost.

The issue rate follows the healthy planes: in each group of eight data slots
starting at slot 0, 8, 16 or 24, at most ``planes_up`` cells are picked, so at
most four cells per frame per healthy plane. With no healthy plane nothing is
issued.

Cells of a queue leave in queue order. Sequence numbers are stamped at issue:
per destination and class for unicast and per class for multicast, starting
at 0 after reset and wrapping from 4,095 to 0.

Grant lifetime
--------------

A VOQ's credit is in use when a cell of the VOQ issues or a grant raises its
balance. A sweep visits every VOQ once per sweep period, ``2^ceil(log2(8 *
NUM_FI))`` cycles (512 at full size). When a VOQ has held credit without use
for at least ``GRANT_LIFETIME`` cycles, and all its requested steps are
granted (R equals G), the FI returns the credit of every whole step past the
step in use, at most ``REQUEST_WINDOW`` cells of them, and keeps the rest. The
return happens no later than ``GRANT_LIFETIME`` plus two sweep periods after
the last use. The returned cells are added to the returned total of the
STATUS entry and requested again as one step.

Entries sent by the scheduler
-----------------------------

The scheduler sends REQUEST, STATUS and DISCARD entries, at most one per
cycle, with its own node number as source, the three flag bits zero and the
reserved payload bits zero.

.. list-table::
   :header-rows: 1

   * - Entry
     - Payload
     - Sent
   * - REQUEST
     - R and E of the VOQ
     - when R or E changes, and on refresh
   * - STATUS
     - returned total and next sequence number to stamp
     - when credit is returned or the VOQ's balance runs out, and on refresh
   * - DISCARD
     - sequence numbers of unicast cells discarded at a dead plane
     - once for each such cell

Discards go first, then changed entries, and refresh entries take what is
left. A changed entry is queued once however often it changes before it is
sent, and it carries the values current when it is sent.

The refresh is a sweep over the REQUEST and STATUS items of every VOQ, paced
so that one pass takes seven eighths of ``REFRESH`` whatever the load. The
sweep steps through the destinations fastest, starting after this FI's own
node number, then through the two entry types and the classes, and a step
that finds a VOQ that has neither issued nor requested since reset sends
nothing. While a step is due, the sweep takes at least every other entry the
hub accepts, and every entry while it is more than three steps behind its
pace. Two sends of one item are therefore at most ``REFRESH`` cycles apart as
long as the hub accepts at least ``16 * NUM_FI`` scheduler entries in every
seven eighths of ``REFRESH``. A ``REFRESH`` of 0 counts as 65,536.

The sweeps of all FIs address different destinations at any one time, so the
refresh load on a PE output is the same as on an FI link. The budget at full
size and the resend times measured there are given under `Refresh budget`_.

A DISCARD entry carries two numbers of one destination and class when two
discard notes of that flow come one after the other, and otherwise one number
with ``b_valid`` zero.

Planes
------

A plane is healthy for destination ``d`` when its link is UP, its queues hold
nothing left from an earlier time the link was not UP, and the plane's
reachability shows ``d``. Each destination has its own round-robin pointer:
successive unicast cells to ``d`` go to the healthy planes of ``d`` in rising
plane order, wrapping, so while the healthy set stays the same each healthy
plane receives exactly one of any ``k`` consecutive cells, ``k`` being the size
of the set. All pointers start at plane 0 after reset.

A plane leaves every rotation in the cycle after its link's state stops
showing UP, well within the 64 cycles allowed. ``planes_up`` counts the healthy
planes. ``room`` for destination ``d`` holds when the plane its pointer gives
next has fewer than ``NUM_FI - ceil(NUM_FI/NUM_PLANES)`` cells queued or given
to it but not yet queued.

Each plane starts a cell buffer read only in data slots whose index is its
plane number plus one, modulo 8, and only while its link is UP. Beat 0 of the
cell then reaches the link four data slots later, which is the link's ready
cycle three data slots before its phase slot. A plane reads from its unicast
queue first and from its multicast queue otherwise. The
cell is released to the buffer manager after its last beat.

Before beat 0 goes to the link, the header's ``seq``, ``epoch`` and ``seg_len``
are replaced by the stamp. The stored ``crc`` was formed with these three
fields zero, and the spray XORs it with ``crc32_chunk_term`` of a header column
that holds only the stamped fields, so the cell leaves with the CRC of the
bytes it carries and is not stored again.

The beats follow the link's contract for a cell producer:

* Beat 0 is given to the link only in a cycle where ``tx_cell_ready`` is high
  and the link is UP.
* Beats 1 to 7 follow on consecutive cycles. The control slot
  (``frame.control_slot``) is the one cycle that is skipped, and no beat is
  given in it.
* Beat ``b`` of a read started in data slot ``s`` reaches the link in data slot
  ``s`` + 4 + ``b``.

A cell whose beat 0 finds ``tx_cell_ready`` low or the link not UP is not sent.
It is released like a sent cell and is not named in a DISCARD entry, so its
destination recovers it as a lost cell. This can only happen when the link
leaves UP between the read start and beat 0, four data slots later.

When a link leaves UP, the unicast and multicast cells queued for its plane,
and those given to it but not yet queued, are discarded in the plane's own
data slots, one per eight slots, and each is released. Every discarded unicast
cell is named in a discard note and so in a DISCARD entry. A discarded cell is
never sent on another plane. Cells whose beats had started toward the link
are left to the link.

Multicast
---------

A plane carries multicast when it is healthy and reaches every FI that some
healthy plane reaches. The multicast map is the set of such planes. It is
taken over by a new map at most once per ``EPOCH_MIN`` cycles, and each change
advances the 2-bit multicast epoch. A segment goes whole to one plane: with
``h`` the exclusive OR of the four 3-bit fields of its group and ``n`` the number
of planes in the map, it goes to the ``(h mod n)``-th plane of the map counted
from plane 0. Every cell is stamped with the epoch current when its segment
started, and unicast cells with the current epoch.

Each multicast queue has at most one open segment, and each plane carries at
most one open segment, so segments of different classes can be open at once
on different planes, and the cells of two segments never mix on one link. A
segment starts only when it is wanted on its plane, the plane is in session,
carries no open segment, its plane multicast queue has room, and the plane's
multicast allowance covers the whole segment. Two segment starts are at least
three cycles apart. Once started, a segment always completes on its plane,
also when the plane fails, in which case its cells are discarded.

A plane is in session while it is healthy and the last HELLO from its PE shows
UP. The FI keeps three counts for each plane, all zero while the plane is out
of session and restarted at zero when it enters a session:

.. list-table::
   :header-rows: 1

   * - Count
     - Grows by
   * - Wanted
     - the length of each class's head segment when it is registered
   * - Started
     - the length of each segment that starts, and of each registration
       given up
   * - Sent
     - the length of a segment when its first cell is read for the link, and
       up to the started count whenever no started segment is left to read

A class registers its head segment once the segment's plane is settled,
when the plane is in session and the plane's wanted count plus the segment's
length is at most 127 cells ahead of the plane's ``ALLOW`` total. Each class
holds one registration at a time, and a plane takes one registration per
cycle, the lowest class first. The PE grants up to the wanted count and at
most 127 cells at a time, so every grant ends on a registration's end and
covers whole segments. A segment is covered once the ``ALLOW`` total has
reached the end of its registration (the wanted count just after it was
registered). A registration is given up when the head segment leaves without
starting or the map moves it to another plane, one per cycle, and the class
then registers again on its new plane.

The wanted and sent counts go to the PE in the link's PAUSE entry. Wanted is
never behind started, so the PE never gives allowance for a segment that is
not waiting. Sent lags started only by the segments still queued in the FI,
so the PE never takes a segment as lost while it waits in a plane queue. A
registration given up while segments of its plane are queued is reported
once those have been read, so with multicast queued on the plane without a
break its allowance stays out until the break.

A multicast segment is cut when its first cell was read for the link and a
later cell is discarded at the link's failure. The first discarded cell of a
cut segment is named in a multicast DISCARD entry with the segment's first
sequence number, the discarded number, the plane and the class. The group's
members are known only to the PE, so the FI sends the entry to every FI, its
own included, that has an UP session and is reached by an UP plane, one FI per
entry slot of the entry hub and ahead of the scheduler's entries. The rest of
the segment, and a segment whose first cell is discarded, are not named,
because no member received a cell of them. The hub holds one cut per plane,
and a cut that finds it full is dropped and counted as a dropped control
entry, which leaves its members to ``MCAST_TIMEOUT``.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Unit
     - Default
     - Meaning
   * - ``NUM_FI``
     - both
     - 64
     - Destination FIs, 4 to 64
   * - ``NUM_PLANES``
     - both
     - 8
     - Planes, 4 or 8
   * - ``VOQ_CELLS``
     - scheduler
     - 32,768
     - Cells of the VOQ buffer, which sizes the step lists
   * - ``STEP_LIMIT``
     - scheduler
     - 32
     - Largest request step of several segments, in cells
   * - ``MCAST_QUEUE_DEPTH``
     - spray
     - 8
     - Cells per plane multicast queue
