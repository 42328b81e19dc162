Packer and VOQ buffer
=====================

This chapter adds to the chapter on cells what you see of the packer and the
VOQ buffer manager at the host ports and at the buffer's ports to the VOQ
scheduler and the spray. ``N_Q`` below is the number of queues,
``NUM_FI`` x 8 unicast queues plus 8 multicast queues.

Queues and segments
-------------------

A unicast packet goes to the queue of its destination FI and class, and a
multicast packet to the multicast queue of its class. Each host port keeps at
most one open cell per queue, and packets of one port and queue are packed
into it in the order they were sent.

The segment limit in force is ``SEG_LEN`` held to the range 1 to 88: a value
of 0 acts as 1, and a value above 88 acts as 88. Because a segment only ends
at a packet end, it can grow by the cells of one packet past the limit, and
88 keeps every segment within the 127 cells of the 7-bit length field.

A cell that becomes full with a packet end in its last chunk ends its segment,
whatever the segment's length, so the last cell of a segment is never followed
by an empty open cell.

All packets of one multicast segment have the same group, and the group is the
``dest`` of each of its cells. When a multicast packet starts and the port's
open cell for its class belongs to another group, that cell is closed first and
ends its segment. This happens at the packet's first transfer, also when the
packet is dropped later for a fault found in a later transfer.

Cell contents and CRC
---------------------

Bytes of a transfer outside ``tkeep`` are stored as zero, so the padding at the
end of a packet's last chunk is zero. A chunk past ``num_chunks`` reads back
from the buffer as zero, whatever its row held before. Every byte of a cell
read out is therefore defined.

The packer computes the cell CRC while it fills the cell and writes it into
the header when the cell closes. It is the CRC of the chapter on cells, taken
with ``crc``, ``seq``, ``epoch`` and ``seg_len`` all zero, because those fields
are stamped only when the cell leaves its queue. The packer writes them as
zero. Whoever stamps them must fold their terms into ``crc`` before the cell
leaves the FI (the CRC is affine in the cell bits, so each stamped bit adds a
fixed term).

Idle close
----------

An open cell whose last chunk ends a packet is closed idle, ending its
segment, when no packet of the same port and queue has joined it for
``IDLE_CLOSE`` cycles. The time counts from the cycle the packet end leaves
the port's input slice (see below). The cell is never closed earlier. It is
closed within ``IDLE_CLOSE`` + ``N_Q`` + 17 x ``k`` + 11 cycles, where ``k`` is
the number of other idle closes of the same port in that time, and so always
within ``IDLE_CLOSE`` + 18 x ``N_Q`` + 11 cycles. A value of 0 closes the cell
at the first visit after its packet end.

Host port flow control
----------------------

Each host port has a two-transfer input slice, and ``tready`` is high while the
slice has room. A transfer that has entered the slice is taken in order. The
first transfer of a packet waits in the slice until the packet is admitted, so
``tready`` goes low once a second transfer waits behind it. A packet is
admitted when all of these hold:

* the queue holds fewer cells than the free cells shifted right by
  ``VOQ_ALPHA_SHIFT``,
* the packet's class holds fewer cells than ``CLASS_THRESHOLD`` of that class,
* the free cells number at least 176, four times 44, or the port's own spares
  number at least 44.

The buffer is shared. Any host port can take any free cell, and a freed cell
becomes free for every port. The free cells are the cells that no port and no
queue holds. Spares are the cells of a dropped packet, which the port keeps
and uses first for its next packets. The 176 free cells cover one packet of
the longest kind in progress on each of the four ports, so a packet that has
started never waits for a freed cell. The reserve does not scale with the
buffer: it holds back 176 of 32,768 cells (0.5%) at the full size, and 176 of
1,024 (17.2%) in a 1,024-cell build.

A queue holds every cell taken for it and not yet dequeued: its open cells,
the closed cells of segments not yet spliced, and the spliced cells. A cell
is counted from the cycle its packet takes it. When a packet is dropped after
it took cells, those cells leave its queue's count one per cycle. A second
packet of the same port that is dropped in that time waits in the port's
pipeline until they have all left, which can hold the port for up to 42
cycles. A class holds the sum over its queues. A port is
never held by another queue's or another class's limit.

Once admitted, a packet is always taken whole.

Stop toward the hosts
---------------------

``fi_host_stop`` has one bit per queue, numbered like the queues of the
packer: ``8 x dest + class`` for a unicast destination and ``512 + class``
for multicast. Bits of destinations at or above ``NUM_FI`` are zero. The four
host ports share the vector. A host that holds back the packets of a
destination and class while its bit is high, and whose reaction time the
margin covers, is not held by ``tready`` because of that queue's or class's
limits. ``tready`` low remains for a host that ignores the stop, and for a
buffer whose free cells are below the reserve.

A queue's bit is raised when the cells it holds reach the queue limit minus
``STOP_MARGIN``, and lowered when they fall below that level minus
``STOP_HYSTERESIS``. Every queue of a class is stopped the same way against
``CLASS_THRESHOLD`` of the class, by the class's cells. Levels stop at zero.
A queue over its own level stops only that queue, for every port.

.. list-table::
   :header-rows: 1

   * - Event
     - First cycle the bit follows it
   * - A cell taken for the queue (stage C of the port's pipeline)
     - 4 cycles after the cycle the packet's beat leaves stage C
   * - Dequeue request (``sched_bm_deq_valid``)
     - 3 cycles after the request cycle
   * - Change of the queue limit (free cells)
     - 3 cycles after ``stat_free_count`` changes, 4 for the lower level
   * - Write of ``STOP_MARGIN``, ``STOP_HYSTERESIS`` or ``CLASS_THRESHOLD``
     - 2 cycles after the configuration changes, 3 for the lower level

The margin must cover the host's reaction time in cells, counting the cells
of a packet already started: a port at full rate takes about one cell every
four cycles, and a packet of 9,216 bytes takes up to 39 cells. A class
threshold at or below ``STOP_MARGIN`` keeps its class stopped. While the free
cells are counted after reset the queue limit is low, so the bits rise and
then fall as free cells appear. ``tready`` is low during that time anyway.
During initialization every ``tready`` is low. A port can also be held
briefly by its own closes and by the buffer: an idle close takes at most one
cycle from the port, the splices of all four ports share one splice per
cycle, and two ports whose chunks meet on one buffer bank wait their turn.

Drops
-----

A packet dropped under the host interface rules is counted once, when the
transfer in which its fault was found leaves the input slice. The transfers after that one
are taken and discarded up to ``tlast``. Nothing of a dropped packet reaches a
cell that is read out, and the packet after it in the same queue continues the
open cell at the chunk where the dropped packet started. A unicast destination
is checked as the full 12-bit ``dest`` field, so any of bits 15:10 of ``tuser``
set makes it invalid.

Buffer manager ports
--------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - ``BM_DEQ_LATENCY``
     - 2 cycles from ``sched_bm_deq_valid`` to ``bm_sched_deq_valid``
   * - ``BM_READ_LATENCY``
     - 3 data slots from a read start to its beat 0
   * - Initialization
     - ``VOQ_CELLS`` / 4 + 3 cycles after reset for the pools, ``N_Q`` + 3 for
       the packer's tables
   * - Segment notices
     - at most one per cycle, in splice order per queue

A segment notice is given in the cycle after its segment is linked into the
queue, and the scheduler may dequeue from that cycle on. The response carries
the queue, the cell, and ``seg_start`` and ``seg_end`` equal to the flags in
the cell's header. Dequeues of one queue may come on consecutive cycles.

Plane ``p`` starts a read only in a data slot whose index is ``p`` mod 8, with
``spray_bm_read_valid`` high for that one cycle. Beat ``b`` of a read started in
data slot ``s`` is valid in data slot ``s`` + 3 + ``b``, with ``sop`` on beat 0
and ``eop`` on beat 7. A plane may start its next read in the data slot of
its previous read's eighth beat read, that is eight data slots after the
start.

A cell is freed through ``spray_bm_free`` at most once per cycle, after its last
beat has been delivered or after it is discarded, and only once per dequeue.

Statistics
----------

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``stat_drop``, ``stat_drop_reason``
     - Packet dropped at host port ``i``, one pulse per packet, with its
       reason: malformed (``tkeep`` or destination), longer than 9,216 bytes,
       or shorter than 64 bytes, in that order when a transfer has several
   * - ``stat_voq_drop``
     - Cells that a dropped packet had taken, with its queue, one record per
       packet and at most one per cycle. A packet dropped at its first
       transfer took no cell and gives no record.
   * - ``stat_spare_count``
     - Spare cells each host port holds
   * - ``stat_class_count``
     - Cells held per class
   * - ``stat_queue_index``, ``stat_queue_count``
     - Cells held by one queue, one cycle after the index
   * - ``stat_free_count``
     - Free cells, two cycles old
   * - ``stat_queued_count``
     - Cells spliced and not dequeued
   * - ``stat_in_read_count``
     - Cells dequeued and not yet freed
   * - ``stat_held_count``
     - Cells each host port has taken and not spliced

The FI counts ``VOQ_ENQ`` from the segment notices, ``VOQ_DEQ`` from the
dequeue responses and ``VOQ_DROP`` from ``stat_voq_drop``. Admission itself
never drops a cell, so ``VOQ_DROP`` counts only the cells of packets dropped
under the host interface rules after they had taken cells.
