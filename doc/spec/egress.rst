FI egress behaviour
===================

This chapter says what an FI does with the cells its plane links deliver, up
to the packets on its four host ports. It completes the host interface and cell
rules of the interface specification. The registers named here are in the
register chapter.

Cells taken
-----------

A plane link hands on the beats of a cell as they arrive, eight beats with at
most one idle cycle between two of them, and flags with the last beat whether
the end-to-end cell CRC matched. The egress writes the beats into its buffer
as they come and decides at the last beat. A cell whose check failed is never
taken. It is not counted, ends no credit, and its room in the buffer is used
again by the next cell of the same plane.

A checked cell is taken when its header has a cell type of unicast or multicast, a
source FI below ``NUM_FI`` and, for unicast, a destination equal to the FI's
own node number. Any other cell is dropped and counted. A multicast cell is
also dropped when, at its first beat, the multicast cells counted as held
reach ``EGRESS_CELLS`` minus ``TOTAL_LIMIT``. A cell is counted a few cycles
after its last beat, so multicast may hold up to two cells per plane more than
that. Any cell is dropped when the egress buffer has no free cell. Nothing is taken while the FI is initializing.

Once the FI is initialized, every checked unicast cell of a valid source
addressed to this FI ends its credit, whether it is taken or dropped for room,
unless its source is closed or being flushed (see New sessions).
Its credit end is given to the credit scheduler in the cycle after its last
beat is checked, which is at most 18 cycles after its first beat arrived.

A taken cell is malformed when its boundary fields cannot be true: no data
chunks, more than four ends, ends not in ascending order, an end at or past
``num_chunks``, chunks after the last end in a cell that is not full, or such
chunks in the last cell of a segment. A malformed cell is kept in sequence but
is treated as missing for reassembly.

Unicast order
-------------

A unicast flow at the egress is a source FI and class. Its cells are released
to reassembly strictly in sequence number order, wrapping from 4,095 to 0, and
no number is released twice. The order between cells of different flows is
free. A cell whose number is behind the flow's next
expected number (by 1 to 2,047) is dropped when it becomes the oldest cell of
its plane for the flow.

A flow that waits for its expected number declares that number lost in three
cases:

#. A discard entry of the source named the number.
#. Every enabled plane link has been UP for at least ``LOSS_TIMEOUT`` cycles,
   and the flow has a cell waiting from every enabled plane. Each plane
   delivers a flow's cells in order, so every plane has passed the number.
#. The flow has waited for the number for ``LOSS_TIMEOUT`` cycles with cells
   behind it present.

In every case the number must lie behind the source's last reported next
number, so a cell that the source has not sent yet is never declared lost. A
declaration ends one credit of the flow.

The loss sweep visits every flow once per ``NUM_FI`` times 8 cycles (the sweep
period). When a declaration finds the two-entry queue toward the release
engine full, the sweep visits that flow again, which adds two cycles to the
period. A number named by a discard entry, or passed by every plane, is
declared at the first visit that finds the flow waiting for it. A wait for the
timeout is measured from a visit, so under rule 3 a number is declared lost no
earlier than ``LOSS_TIMEOUT`` cycles and no later than ``LOSS_TIMEOUT`` plus
two sweep periods and a few cycles after the flow started to wait for it, as
long as the report allows it. A ``LOSS_TIMEOUT`` of 0 turns every declaration
off.

The egress keeps the numbers of the latest discard entry of each flow, one or
two. A later entry for the flow replaces them, and a number that the flow has
passed is forgotten at the next visit. A number is taken only when it lies 0
to ``TOTAL_LIMIT`` - 1 ahead of the flow's expected number. A number that lies
``TOTAL_LIMIT`` or more ahead is dropped at the next visit and counted as a
dropped control entry (``ENTRY_DROP`` and error bit 3), once per entry. A
number that is forgotten, dropped or replaced before the flow waits for it is
declared under rule 2 or 3 instead.

Multicast order
---------------

Multicast cells are not reordered. Each plane has one multicast context, and a
segment is taken whole from one plane. A cell with ``seg_start`` opens a
segment. Each further cell of the segment must carry the next sequence number
and the segment's source FI and class. A cell that breaks this is dropped,
the segment is broken, and every later cell on that plane is dropped until the
next ``seg_start``. A new ``seg_start`` while a segment is open breaks the open
segment and opens the new one. A segment with no cell for ``MCAST_TIMEOUT``
cycles is broken.

A multicast DISCARD entry names a segment cut at a failed link of its source
(see the credit protocol chapter for its fields). The egress keeps the latest
such note per plane for ``MCAST_TIMEOUT`` cycles. The open segment of that
plane is broken by the note when it has the note's source, class and first
sequence number and waits for a number from the first to the discarded one,
and either it waits for the discarded number itself or it has had no cell for
``MCAST_TIMEOUT`` / 8 cycles (shifted right by three). The second case covers
the cells that were on the failed link and were lost with it. A note of a
source that is being flushed is ignored, and a segment broken by a note does
not count as a timeout.

Each source FI has a latest epoch. A cell whose epoch is one or two ahead of it
(modulo 4) makes its epoch the latest, and a cell whose epoch is three ahead,
that is one behind, is dropped and breaks the segment it belongs to. The first
multicast cell of a source after reset sets its epoch.

Packets
-------

Packets are rebuilt per context: a unicast flow, or a plane for multicast. A
packet is delivered only once all its cells are present and in order. When a
cell is missing or malformed, the packet it interrupts is discarded whole, and
so is every cell that continues it, up to the next packet start. A packet that
starts after the missing cell is delivered. In a broken multicast segment every
packet that reaches past the break is discarded.

A packet leaves on host port ``PORT_MAP[src_port]``, where ``src_port`` is taken
from the first cell of its segment, or from the first cell after a missing one.
Packets of one flow (source FI, source host port and class) leave in the order
they were sent, multicast packets within each group, with the ``tuser`` fields
of the interface specification. Multicast packets follow the same port map.

Host ports
----------

Each host port sends a packet as consecutive transfers, 64 bytes each but the
last, with ``tkeep`` exact on the last. Once the first transfer of a packet is
valid, ``tvalid`` stays high until its last transfer is taken. ``tvalid`` never
waits for ``tready``, and the transfer on the port holds until it is taken.

A port chooses what to send next in runs. A run is either one packet that
completes in a cell together with the whole packets that follow it in that
cell, or a single packet when no other packet completes in its last cell.
Class 7 runs go first, then class 6, then classes 0 to 5 by deficit round
robin, with a quantum of ``EGRESS_WEIGHT`` times 512 bytes per turn (a weight
of 0 counts as 1) and the deficit counted in 16-byte chunks of the runs sent.
A class whose queue is empty at its turn loses its deficit. Classes 0 to 5
share a busy port in proportion to their weights over many runs.

Multicast pause
---------------

The egress counts, for each class, the multicast cells it holds that carry
only whole packets, that is every multicast cell of the class held except
those of packets still open. It also counts every multicast cell held, open
segments included. A class is paused on every plane link (``paused`` of the
link-local state) while its own count is paused, and every class is paused
while the total count is paused:

.. list-table:: Pause thresholds
   :header-rows: 1

   * - Count
     - Pauses
     - Pause when above
     - Resume when below
   * - Cells of whole packets, per class
     - Its class
     - ``MCAST_PAUSE``
     - ``MCAST_RESUME``
   * - Every multicast cell
     - Every class
     - ``MCAST_TOTAL_PAUSE``
     - ``MCAST_TOTAL_RESUME``

Multicast room
--------------

The egress buffer holds 4,096 cells (``EGRESS_CELLS``). Unicast may take up
to ``TOTAL_LIMIT``, which the credit scheduler applies to its credits
outstanding plus the unicast cells held, and multicast has the rest. A
multicast cell is dropped when the multicast cells held reach
``EGRESS_CELLS`` minus ``TOTAL_LIMIT`` (see Cells taken), so multicast never
takes the room that unicast was granted.

Multicast must not run out of room while a pause travels to the planes. Take
the host ports stalled and unicast holding its ``TOTAL_LIMIT``. When the total
count crosses ``MCAST_TOTAL_PAUSE``, each plane may be inside a segment, and
before the pause takes effect at a PE output it may start one more, which is
then sent whole. The cells that arrive while the pause entry waits for its
control slot and crosses the link are the pause delay, at most 99 cycles.
Every control beat carries the link's pause state, so a lost control beat
delays the pause by one frame of 33 cycles and no more. A plane link
delivers at most four cells per frame.

A segment closes at the first packet end at or past ``SEG_LEN`` cells. The
packet that crosses that point may start in the last chunk of cell
``SEG_LEN`` - 1 and, at 9,216 bytes, fill 39 more cells, so a segment holds at
most ``SEG_LEN`` + 38 cells, 54 at the reset value of 16.

.. list-table:: Multicast budget at the reset values and eight planes
   :header-rows: 1

   * - Item
     - Cells
   * - Egress buffer
     - 4,096
   * - Unicast, ``TOTAL_LIMIT``
     - 2,048
   * - Total pause threshold, ``MCAST_TOTAL_PAUSE``
     - 1,024
   * - Two 54-cell segments on each of eight planes, 8 x 2 x 54
     - 864
   * - Pause delay, 99 cycles or three frames of four cells on eight planes,
       8 x 3 x 4
     - 96
   * - One lost control beat, one frame of four cells on eight planes, 8 x 4
     - 32
   * - Counting margin
     - 32
   * - Left over
     - 0

The counting margin covers the cells that have started but are not yet
counted, at most two per plane (see Cells taken), and the one cell by which
the count passes the threshold before the pause is raised.

The reserve above ``MCAST_TOTAL_PAUSE`` is therefore ``NUM_PLANES`` x (2 x
(``SEG_LEN`` + 38) + 16) + 32 cells, and it must fit in ``EGRESS_CELLS`` minus
``TOTAL_LIMIT`` minus ``MCAST_TOTAL_PAUSE``. The ``SEG_LEN`` register refuses
a length for which it does not (see the register chapter): at the reset
values and eight planes the longest length taken is 16, and at four planes
it is 78. Lower ``MCAST_TOTAL_PAUSE`` or ``TOTAL_LIMIT`` before you write a longer
length. The check is made when ``SEG_LEN`` is written, so if you raise
``MCAST_TOTAL_PAUSE`` or ``TOTAL_LIMIT`` later, lower ``SEG_LEN`` first or the
reserve no longer holds. Multicast cells beyond ``EGRESS_CELLS`` minus
``TOTAL_LIMIT`` are dropped and counted, which breaks their segments and
discards their packets.

The reset values of the limits and thresholds are chosen as follows:

* ``TOTAL_LIMIT`` is 2,048, half the buffer. One FI's four host ports drain
  unevenly from moment to moment, and grants must not stop while a port could
  drain. The throughput run at eight planes decides the final value.
* ``CLASS_LIMIT0`` to ``7`` are 2,048 too. A load carried in a single class
  must reach the same room as a load spread over all eight, so no class limit
  holds a class below the total limit at reset. A lower class limit is a
  choice that you make to isolate classes from each other.
* ``MCAST_TOTAL_PAUSE`` is 1,024 and ``MCAST_TOTAL_RESUME`` 896, which leaves
  the reserve of the table above.
* ``MCAST_PAUSE`` is 768 and ``MCAST_RESUME`` 640, below the total threshold,
  so one class of complete packets is paused before it alone fills the total
  count. Both pairs have 128 cells of hysteresis.

Counters toward the credit scheduler
------------------------------------

The egress gives the credit scheduler the unicast cells it holds per class.
A cell counts from its write until it is freed, which is when its last packet
has been sent, discarded, or when it is dropped.

New sessions
------------

When the session with a peer FI is flushed (see the credit protocol chapter),
the session unit of the FI flushes that source in the egress and clears the
source's open bit until the new session starts.

.. list-table:: Session ports of the egress
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``session_egress_flush_valid``
     - in
     - A flush of one source is asked for, held until it is taken
   * - ``session_egress_flush_source``
     - in
     - The source FI to flush
   * - ``egress_session_flush_ready``
     - out
     - High in the cycle the flush is taken
   * - ``session_egress_source_open``
     - in
     - One bit per source FI. The cells of a source whose bit is clear are
       dropped.

A cell whose source is closed when its last beat is checked is dropped. It
ends no credit, its room is used again by the next cell of the same plane,
and it counts as a quiet drop (error bit 5).

A flush is taken when the egress is initialized and no other flush runs. From
the cycle after it is taken until it ends, the source is treated as closed
whatever its open bit, so a cell of the source that arrives during the flush
is dropped and counted the same way. The flush does the following:

* It drops every cell of the source that waits for order, and breaks the
  open packet of each of the source's eight flows and any multicast segment
  of the source that is open on a plane. The packets broken are discarded
  and counted as discarded.
* It sets the expected number of each of the source's flows to 0 and forgets
  their reports, discard numbers and block times. A report or discard entry
  of the source that arrives while the flush runs is ignored, and no number
  of a flow is declared lost before its first report after the flush.
* It forgets the source's multicast epoch, so the source's next multicast cell
  sets it.

Complete packets already queued for a host port are still sent. A cell that
could be released when the flush was taken may be released to reassembly
before the flush reaches its flow, or dropped by the flush. Either outcome
is allowed, and a packet that such cells complete is delivered.

No credit end of the source leaves from the cycle after the flush is taken
until the flush has ended and the source is open again, whether for a cell
written, a cell dropped for room or a number declared lost. A credit end of
the source in the cycle the flush is taken still counts for the old session.

A flush ends within ``NUM_FI`` times 8 plus 64 cycles after it is taken, plus
two cycles for each cell of the source that waited for order, as long as the
host ports drain and the sweep does not stall. A flush asked for while
another runs is taken once the first ends.

Statistics
----------

The egress gives the statistics block the events below. The packets and
bytes sent on each host port are counted from the port's transfers.

.. list-table:: Egress events
   :header-rows: 1

   * - Counter or error bit
     - Event
   * - Class field 0, cells delivered
     - A cell is freed by the read of a host port, which is the read of the
       last packet piece it carries. A cell whose last piece is discarded is
       not counted. Up to two cells of a class are counted in a cycle.
   * - Class field 2, pause events
     - The class's pause toward the planes rises
   * - Class field 3, packets discarded
     - A packet is discarded whole at reassembly, including one that a flush
       breaks
   * - Class field 4, losses declared
     - A unicast number is declared lost
   * - Class field 5, multicast drops for room
     - A multicast cell is dropped because the held multicast cells reached
       ``EGRESS_CELLS`` minus ``TOTAL_LIMIT``
   * - Error bit 4
     - A unicast number is declared lost
   * - Error bit 5
     - A cell is dropped because its source is closed or being flushed
   * - Error bit 9
     - A multicast segment times out. A segment broken by a flush or by a
       cut note does not count.
   * - Error bit 10
     - A multicast cell is dropped for lack of room
   * - Error bit 3 and ``ENTRY_DROP``
     - A discard number lies outside the window

Reset
-----

After reset the egress clears its state for ``NUM_FI`` times 8 plus
``NUM_PLANES`` cycles. It drops cells that arrive before then, and every
``tvalid`` stays low from the reset until a packet is ready after it. Packets
and cells in flight at a reset are lost.
