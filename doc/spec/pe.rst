Plane element
=============

A PE forwards every good unicast cell from the link it arrives on to the link
that the route table gives for the cell's destination FI, and forwards every
addressed control entry in the same way by its destination FI. It does not
change a cell, except that the link recomputes the cell CRC.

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

A cell that is kept is stored in the shared buffer. With ``NUM_LINKS`` up to
8, a unicast cell is dropped only when every one of the ``PE_CELLS`` rows is
held, or was freed less than two cycles before the cell starts to be stored.
With more links, the rows are split into ``NUM_LINKS / 8`` equal parts, and in
each cycle every cell starting to be stored is offered one part, a different
part for every link that starts in that cycle and a different part in the
next cycle. The same rule then applies within the part. A dropped unicast
cell sets error bit 4. Credit keeps a working fabric far from this case, so
the drop is treated as an error.

Cells of one flow (input link, output link and class) leave in the order they
arrived. Cells of different flows have no order between them.

Each output link sends at most one cell per eight data slots, counted from its
own phase slot. Classes 7 and 6 are served first, in that order. Classes 0 to
5 share the remaining cells by weighted round robin counted in cells, with
weights ``OUT_WEIGHT0`` to ``OUT_WEIGHT5``, where a weight of 0 counts as 1.
A class that has no cells waiting takes no share. A weight change takes effect
at the next turn of that class.

When an output link leaves UP, the cells queued for it are discarded at the
rate it would have sent them, and cells in its transmitter are dropped by the
link.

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
