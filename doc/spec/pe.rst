Plane element
=============

A PE forwards every good unicast cell from the link it arrives on to the link
that the route table gives for the cell's destination FI, copies every
multicast segment to the links of its group's members, and forwards every
addressed control entry by its destination FI. It never changes a cell: every
byte it sends, the CRC field included, is the byte it received, so a cell
corrupted inside the PE is caught by the CRC check of the egress FI.

Cells
-----

When beat 0 of a cell arrives, the PE checks its header. Multicast cells
follow the rules of the next section. A unicast cell is dropped, and sets
error bit 0 (header check), when any of these holds:

* the type is neither unicast nor multicast,
* destination bits 11:6 are not zero,
* the route entry of the destination FI is not valid, or names a link at or
  above ``NUM_LINKS``.

The header check does not wait for the cell's CRC, which is known only at
its last beat. A cell that fails the check therefore counts as a header drop
even when its CRC is also bad, and the bad CRC counts as well, as a CRC error
of its input link.

A cell that passes the check is dropped when its output link is not UP at that
time. It then sets error bit 5 and counts, once its last beat has arrived, and
only when its CRC check passed. Both kinds count in ``HDR_DROP``. A unicast cell
is also dropped when its output and class queue is at its dynamic threshold
(see below) in the cycle its write would start, about two to nine cycles after
beat 0. It counts in ``OUT_REFUSED`` of its output and class and sets no error
bit.

A cell that is kept is written into the shared buffer while it arrives, and
it is queued for its output only when the link's CRC check at its last beat
passed. A cell that fails the check is never queued or sent, and its row can
take another cell ten cycles after the cell started to be stored.

The buffer holds ``PE_CELLS`` rows in groups of 64, and a group can start one
access per cycle. A unicast cell is taken while any row is free, with one
exception that comes from this limit: it is dropped when every group that
holds a row free since the cycle before is taken in the cycle the cell starts
to be stored, by a read or by a cell of a lower input number that starts in
the same cycle. With ``NUM_LINKS`` up to 8 only one cell starts per cycle, so
a cell is dropped only when every row is held or was freed by a read less
than three cycles before. A dropped unicast cell sets error bit 4. Credit keeps a working
fabric far from this case, so the drop is treated as an error.

Cells of one flow (input link, output link and class) leave in the order they
arrived. Cells of different flows have no order between them.

Each output takes at most one cell per eight data slots, counted from its own
phase slot, and can save one turn that it did not use, so a backlog that
starts after an idle time may take two cells in quick succession. Its link
then sends at the link rate. Classes 7 and 6 are served first, in that order. Classes 0 to
5 share the remaining cells by weighted round robin counted in cells, with
weights ``OUT_WEIGHT0`` to ``OUT_WEIGHT5``, where a weight of 0 counts as 1.
A class that has no cells waiting takes no share. A weight change takes effect
at the next turn of that class.

When an output link leaves UP, the cells queued for it are discarded at the
rate it would have sent them, and cells in its transmitter are dropped by the
link.

An output never leaves its link idle in a data slot while it holds a cell
whose first beat arrived 50 or more cycles before, when every input sends unicast at the
full link rate to one output each (a permutation of the links), whatever
groups the cells are written to. This is the worst group-conflict pattern the
PE is built for. Traffic from several inputs to one output is limited by the
output link and meets the same rule.

Multicast
---------

**Allowance.** An FI sends a multicast segment on a link only when the
allowance that the link's ALLOW entry advertises covers the whole segment
(VOQ scheduling and spraying, Multicast), so a segment that has started
always completes. The allowance is given on demand. Each FI link reports in
its PAUSE entry the multicast cells it wants on that link and the cells it has
sent, both cumulative, and the PE advertises in ALLOW the cells it has
granted. The counts are 14 bits wide and wrap, and a count is ahead of another
when it leads by 1 to 8,191.

The counts belong to the link session. A link is in session while it is UP
and the last HELLO of its FI shows UP. Out of session, its granted and
received counts are zero, it is granted nothing, and the allowance it held
goes back to the pool at its next visit, at most ``NUM_LINKS + 1`` cycles
later. Both ends therefore start every count at zero when a session starts.

The links are visited in turn, one per cycle. A link in session whose wanted
count is ahead of its granted count asks for the difference, up to 127 cells
(the longest segment an FI forms, a segment limit of at most 88 cells passed
by the cells of one packet). It is granted when the multicast cells held in
the buffer plus the allowance outstanding on every link, plus the allowance
held by open segments, plus the grant stay within the multicast cap and
within the free rows of the buffer. The cap is ``MCAST_CAP``, and a value
below 127 acts as 127. A link that finds no room waits, and no other link is
granted until it has its grant. An FI keeps its wanted count within 127 cells
of the ALLOW total it has received, so a grant covers whole waiting segments.
A link that wants nothing is granted nothing and holds nothing.

From the cycle in which a link's wanted count, as received, is ahead of its
granted count, at most ``2 * (NUM_LINKS - 1)`` grants go to other links before
the link's own grant, 126 at 64 links. When the pool has room throughout,
the grant comes within ``2 * NUM_LINKS + 1`` cycles, 129 at 64 links. How long
the pool lacks room depends on how fast the outputs send the cells held. The
unit test ``pe_mcast_wait_64`` measures both at 64 links.

The PE counts as received what the FI counts as sent. The first cell of a
segment adds ``seg_len`` to the received count of its link when it arrives,
whether the segment is taken or not, and no more than the allowance the link
holds. Later cells add nothing, so a cell that the link loses inside a
segment costs no allowance. When the FI's sent count is ahead of the received
count, the PE takes the sent count as arrived 66 cycles later (two frames,
longer than the time by which an FI's count leads its first cell on an
in-order link), raises the received count to it, no further than the granted
count, and returns the difference to the pool, at the link's next visit in
which no first cell of the link arrives. A lost first cell therefore holds
its segment's allowance for two settle times and a round of visits after the
sent count arrives (``132 + 2 * NUM_LINKS`` cycles) unless first cells keep
arriving at those visits, and a lost PAUSE or ALLOW entry only delays the
counts. The charge of
a segment that is taken stays counted against the cap until the segment
closes, and the part that its stored cells did not use is then returned.

**Admission.** The first cell of a segment (``seg_start``) is taken when the
link is in session, its ``seg_len`` is not zero and the allowance outstanding on the
link covers ``seg_len``. Every later cell of the segment is taken while the
segment is open. A segment is closed by a cell with ``seg_end`` or by its
``seg_len``-th cell, whichever comes first. The PE holds every segment that
the allowance admits, so no admitted segment is dropped for lack of room.

A segment whose first cell finds too little allowance is dropped whole: none
of its cells is stored, and it counts once in link field 11 (multicast
segments dropped without allowance) and sets error bit 8. A first cell that
arrives while a segment is open closes the open segment and is dropped with
its own segment, counting in ``HDR_DROP``, because a cell between the two was
lost. A later cell with no open segment is dropped and counts in
``HDR_DROP``.

**Hold and replication.** The cells of a segment are written into the buffer as
they arrive and are held until the segment closes. A cell that fails its CRC
check is never stored, and the segment goes on without it.

The first cell of a segment looks up the segment's group in the group table
once the cell is written. The members are the FIs whose bit is set in the
entry read, mapped to their links by the unicast route table, on links that
are UP when the lookup is answered. Lookups are answered one per cycle for the
whole PE, in the order the first cells are written (lanes in turn at more than
eight links), and a table command can take a cycle between them. With no other
lookup and no table command waiting, the answer comes at most 26 cycles after
beat 0 of the first cell arrives. A write to the group's entry that completes
before beat 0 of the first cell arrives is seen by the segment, and one that
completes after the segment closes is not. Between the two, the order is free.

A segment that closes with its last cell (``seg_end`` or its ``seg_len``-th
cell) is then replicated, once its lookup has been answered. Replication takes
one segment per cycle, whatever the number of members, and puts one entry for
the whole segment on the multicast queue of the class of every member in that
cycle. Segments wait for replication in the order their first cells were
written, for each group of links that share a write lane (links ``p``,
``p + 8``, ``p + 16`` and so on share lane ``p``), and the lanes take turns.
A segment therefore also waits for the segments of its lane whose first cells
came earlier to close. A segment holds at least one cell of the multicast
cap while it waits, so the cap bounds the segments waiting, and the PE holds
as many as the largest cap allows.

A member whose link is no longer UP gets nothing. A member is refused when
its multicast queue of the class is at its threshold (see Dynamic thresholds)
when the segment is replicated. The refused copy counts the segment's stored
cells in ``OUT_REFUSED`` of the member's link and class, and the other members
take their entries as usual. Multicast is lossless toward every receiver whose
queue stays under its threshold: each segment admitted for it is queued for
its link.

A segment that never completes is freed whole and goes to no output. That is
a segment closed because its link left its session, because a first cell arrived
before its last cell, or because its last cell found no room in the input's
elastic buffer. A segment with no member left, every member refused included,
is freed as well, and one with no cell stored is dropped.

A multicast cell can be dropped for lack of a row like a unicast cell. It then
sets error bit 8, and its segment goes on without it.

**Sending.** An output sends a multicast entry whole, cell after cell, before it
starts the next multicast entry. Within a class, unicast and multicast cells
take turns while both wait, so unicast cells can fall between the cells of an
entry. A class whose bit is set in the PAUSE entry last received on the output
link starts no new multicast entry, and an entry already started is sent to its
end. A PAUSE entry holds every multicast entry that would start 66 cycles (two
frames) or more after the control beat that carries it has arrived. Unicast is
never paused. Entries of one output and class leave in the
order they were made, so segments of one class from one input link to one
output leave in the order they arrived. Segments from different input links
have no order between them.

**Release.** A row is freed when the last entry that holds it has read it, in
whatever order the outputs read it, and can take another cell from the third
cycle after that read starts. Every entry of a segment is made in the same
cycle, before any output can read the segment. A segment with no member has
its rows freed one per cycle.

Dynamic thresholds
------------------

Every output has one threshold per class for unicast and one for multicast:
a queue is at its threshold while it holds at least the buffer's free rows
shifted right by ``3c+2:3c`` of ``ALPHA`` (``c`` the class). A unicast queue
counts its cells and a multicast queue the cells of its entries still to send.
Both the queue count and the free rows are sampled two to three cycles before
the decision, so a multicast queue can pass its threshold by the segments
replicated in those cycles. A multicast queue is also at its threshold while
it holds eight entries, counting the entry made in the cycle before the
decision. An ``ALPHA`` field of 0 lets a queue grow to the free rows.

Group table
-----------

The group table holds the member mask of each of the 4,096 multicast groups,
one bit per destination FI. After a reset of the PE every entry is zero. The
PE clears the table in 4,096 cycles after the reset ends, and while it does so
it takes no table command and keeps every link down. A table command waits at
most eight cycles for the table, so it completes well within the time limit
of indirect access. Each segment looks up one entry at its first cell. When a
lookup and a table command meet, the lookup goes first unless the command has
waited seven cycles, and a lookup after a write to its entry reads the new
mask.

Control entries in the PE
-------------------------

An addressed entry is forwarded to the link that the route entry of its
destination FI names. It is dropped, and counts in ``ENTRY_DROP``, when that
entry is not valid or the link is not UP, when four entries from the same
input link are already waiting, or when eight entries are already waiting for
the output link. Each of these drops sets error bit 3. Entries from one input
link to one destination FI leave in the order they arrived.

Every link sends the same reachability in its REACH entries: the bit of FI
``d`` is set while the route entry of ``d`` is valid and its link is UP. The
ALLOW entry of each link carries that link's own granted count (Multicast
section).

A PE link's HELLO entries carry node number 0, the plane number from
``NODE_ID`` and the link number. With ``CHECK_PEER`` set, link ``n`` takes
only a peer with node number ``n`` and the PE's own plane number.
