Plane element
=============

A PE forwards every good unicast cell from the link it arrives on to the link
that the route table gives for the cell's destination FI, and forwards every
addressed control entry in the same way by its destination FI. It never
changes a cell: every byte it sends, the CRC field included, is the byte it
received, so a cell corrupted inside the PE is caught by the CRC check of the
egress FI.

Cells
-----

When beat 0 of a good cell arrives, the PE checks its header. The cell is
dropped, and sets error bit 0 (header check), when any of these holds:

* the type is not unicast (multicast cells are dropped in this release),
* destination bits 11:6 are not zero,
* the route entry of the destination FI is not valid, or names a link at or
  above ``NUM_LINKS``.

A cell that passes the check is dropped, and sets error bit 5, when its output
link is not UP at that time. Both kinds count in ``HDR_DROP``.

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
a cell is dropped only when every row is held or was freed less than two
cycles before. A dropped unicast cell sets error bit 4. Credit keeps a working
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

Group table
-----------

The group table holds the member mask of each of the 4,096 multicast groups,
one bit per destination FI. After a reset of the PE every entry is zero. The
PE clears the table in 4,096 cycles after the reset ends, and while it does so
it takes no table command and keeps every link down. A table command waits at
most eight cycles for the table, so it completes well within the time limit
of indirect access. In this release no multicast cell reads the table.

Control entries in the PE
-------------------------

An addressed entry is forwarded to the link that the route entry of its
destination FI names. It is dropped, and counts in ``ENTRY_DROP``, when that
entry is not valid or the link is not UP, when four entries from the same
input link are already waiting, or when eight entries are already waiting for
the output link. The last two also set error bit 3. Entries from one input
link to one destination FI leave in the order they arrived.

Every link sends the same reachability in its REACH entries: the bit of FI
``d`` is set while the route entry of ``d`` is valid and its link is UP. ALLOW
entries carry a total of zero in this release, so FIs send no multicast.

A PE link's HELLO entries carry node number 0, the plane number from
``NODE_ID`` and the link number. With ``CHECK_PEER`` set, link ``n`` takes
only a peer with node number ``n`` and the PE's own plane number.
