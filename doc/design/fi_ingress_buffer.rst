FI ingress buffer design
========================

The packer (``ats_fi_packer``) takes the four host ports and packs their
packets into cells that stay open in the cell buffer, one per host port and
queue. The VOQ buffer manager (``ats_fi_voq_bm``) owns that buffer, the free
cells and the linked lists of the queues. A port writes chunks straight into
the buffer as its beats arrive, writes the header when a cell closes, and at a
segment end hands the whole segment over, which the manager splices onto the
queue's tail in one step.

The buffer is shared. Any port takes any free cell, so the free list, the
next-cell tables and the buffer banks are reached by all four ports. Each of
them is either rotated among the ports, so that no two meet, or arbitrated
with a small queue per port.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``ats_fi_packer``
     - Four ports, the cycle counter for idle stamps, the segment limit clamp
   * - ``ats_fi_packer_lane``
     - Input slice, checks and admission (A), table read (B), placement (C)
       and the open-cell table of one port
   * - ``ats_fi_packer_write``
     - The close queue, header writes, splices and the chunk writes and
       links of stage W
   * - ``ats_fi_packer_place``
     - Placement of one beat, closes, headers and splices (stage C logic)
   * - ``ats_fi_packer_sweep``
     - Stamp copy of the table and the idle sweep
   * - ``ats_fi_packer_ring``
     - Cells of the packet in progress and spares from dropped packets
   * - ``ats_fi_packer_close_fifo``
     - Closed cells waiting to write their header and splice, two pushes per
       cycle through an input register
   * - ``ats_fi_packer_crc_terms``
     - CRC terms of the chunks of one beat (stage B)
   * - ``ats_fi_packer_crc_close``
     - Final cell CRC of a header leaving the close queue
   * - ``ats_fi_packer_crc_pkg``
     - Column shift matrices of the CRC
   * - ``ats_fi_voq_bm``
     - Splice arbiter, dynamic limit, cell accounting
   * - ``ats_fi_voq_bm_pool``
     - Free cells in four lanes, rotated over the ports, and the build sweep
   * - ``ats_fi_voq_bm_queues``
     - Splice and dequeue pipelines over the sub-lists, segment links, list
       counts
   * - ``ats_fi_voq_bm_links``
     - Link slots and the next-cell lanes
   * - ``ats_fi_voq_bm_count``
     - Queue and class occupancy, limits and host stop
   * - ``ats_fi_voq_bm_cellbuf``
     - Plane read sequencing and beat assembly around sixteen columns
   * - ``ats_fi_voq_bm_column``
     - Bank RAMs of one column, the per-port write queues, bank arbitration,
       read forwarding and the voiding of freed cells

Packer port pipeline
--------------------

.. list-table:: Stages
   :header-rows: 1

   * - Stage
     - Work
   * - Slice
     - ``tkeep`` byte count and check, bytes outside ``tkeep`` cleared, then
       ``ats_skid_buffer``, two transfers
   * - A
     - Length checks, queue number, admission of a first transfer, choice
       between a beat and an idle close, table read
   * - B
     - Table data, forwarded from the last two table writes, the entry's idle
       age for stage C, the CRC terms of the beat
   * - C
     - Placement against the entry (first transfer) or the packet context,
       cell allocation, closes, running CRC, table write (registered), ring
       update
   * - W
     - Column selection of the four chunks, all written in one cycle, and the
       next-cell link

A first transfer reads the queue's entry at A, and the packet then runs on a
context register in C until its last transfer writes the entry back. Stage B
loads its data whenever it is free and keeps the beat and close decisions of
A as two bits, so the admission decision reaches only a few flops. The table
write leaves C through a register, so the read enable at A never waits on C.
A read that meets the registered write is skipped, and the two-entry history
still covers every write a read can miss, because C writes only when it
completes a step. Stage B judges the idle age of the entry it passes on for
the cycle C will see it. A stalled C only sees an age that is too young, which
delays a close and never makes one early. The age of the newest history entry
is kept the same way for a step that takes its data from there. Middle
transfers use no table port, which is where idle closes go. Stage C keeps one
loop (context to context) of narrow fields: fill, end count and segment
count. The chunk rotation that the plan names as a long path sits in W, from
registered placement, as a 4-to-1 selection per column.

A beat places its chunks from the cell's fill on. When the cell has no room
for all of them, the cell is closed full and the rest go to a new cell, so a
beat takes at most one new cell and makes at most two closes. A packet end
closes its cell when the cell is full or the segment has reached the limit. A
close pushes a header record, with the splice at a segment end, into the close
queue. The queue writes one header per cycle into column 0 and presents the
splice only while stage W holds no unwritten beat, so a segment is never
visible before its chunks.

The close queue registers its pushes before they enter, and only the valid
bits wait on the step's completion. It offers room while its cells and the
registered pushes leave two places.

A dropped packet needs no undo of the table, because its entry is only
written at the packet end. The cells it took stay in the port's ring as spares
and serve its next allocations first. Headers written into a cell that the
dropped packet had filled are rewritten when that cell really closes, and
links written for it are overwritten by the next real link. A link the
dropped packet wrote from a cell that then ends its segment is never read,
because the manager reads the segment link, not the next-cell link, of the
last two cells of a segment.

A new cell is linked behind the cell two places back in its segment (see
Queues). The table entry (169 bits) holds the open cell and the cell before
it, its fill, ``cont``, ``seg_start``, the segment's first two cells and its
length, the ends so far, the destination or group, the time of the last
packet end and the running CRC.

Cell CRC
--------

The CRC of a cell is affine in its bits, so it is the CRC of an all-zero cell
XORed with one term per chunk, and a chunk's term depends only on its bits and
its column. Moving a term one column toward the cell start is a fixed 32 x 32
matrix over GF(2).

The running CRC of an open cell is kept as if its last chunk sat in column 15.
When a beat adds ``k`` chunks, stage C moves the running value back by ``k``
columns and XORs in the beat's terms for a run of ``k`` chunks ending in column
15. Stage B forms these terms from the beat data alone: the term of each chunk
in column 15, moved back as needed, summed for every ``k`` that cell X can take
and for every split point of cell Y. Stage C then only selects by the chunk
count, so the CRC adds one shift and a few multiplexers to the context loop.
At the close queue's head the running value is moved to the cell's last chunk,
and the header's own term and the all-zero constant are added as the header is
written. A dropped packet never writes its entry, so its chunks never reach a
stored running CRC.

Idle sweep
----------

A copy of each entry's active flag and stamp sits in a small RAM that the
sweep reads at one entry per cycle, judging the age a cycle after the read, so every entry is visited every ``N_Q``
cycles while close requests are taken. An expired entry becomes a request in a
four-entry queue. The request rides with the next middle transfer, takes a
free slot at A, or after 16 cycles of waiting takes the slot of a first or last
transfer. Stage C checks the real entry again, so a stale stamp or a packet in
progress on the queue makes the request do nothing. The bound is given in the
packer chapter of the specification.

Cell buffer
-----------

A cell row is sixteen 128-bit columns. Each column is ``BANKS`` (default 8)
``ats_ram_1rw`` banks of ``VOQ_CELLS / BANKS`` rows, and the bank of a cell is
its low three bits. The enable, write enable, row and write data of every
bank come straight from flops of the column, because at 4,096 rows a bank
spans sixteen macros and each of these nets drives all of them.

A plane's read keeps ``num_chunks`` from the header in beat 0 and clears every
later column past it, so the chunks a cell never wrote read as zero without
any write at close.

In a data slot each plane reads one beat of its cell, two columns, and the
phase rule makes the eight beats different, so each column has at most one
read per cycle. Each plane keeps the column pair it reads as a one-hot copy of
its beat count. The cell buffer forms each pair's read from the planes' next
state and a data slot flag of the next cycle, which the manager registers
from the frame cycle, and the column registers it a cycle before the bank is
read. The bank is read in the same cycle as a read formed from the present
plane state would be, so beat 0 still leaves the manager three data slots
after its read starts.

Every port writes at most one chunk per column per cycle, and any port may
write any bank. Every write enters its port's queue for the column
(``WRITE_QUEUE_DEPTH``, default 2), and each port offers the head of that
queue. Each bank has a stage that holds one parked write. A head may move
into the stage when the stage is empty or its write leaves in that cycle,
and among heads for one bank the port first in an order that rotates every
cycle wins. The parked write goes into the bank in the first cycle that
does not read the bank, so each bank still serves the read first. The
arbitration starts from flops only, so a port's ready has no path from any
write of the same cycle. A port is held only when one of its column queues
is full and its head cannot move. A write reaches its bank two cycles after
the port offers it, or later when the bank is read.

A read of a cell whose chunk is still parked or queued takes that data. Only
the port that holds the cell can have queued such a write. The newest one
wins, and a queued write is newer than the parked one of its bank. When a
cell is freed, every parked or queued write to it is voided in the next
cycle and leaves without writing. The new owner's first write reaches a
column at least four cycles after the free, and a bank's writes land in the
order they are parked, so a stale write of the old owner never lands on top
of the new data.

A run of reads on one bank of a column holds the parked write and the
queued writes to that bank for the length of the run. The run is bounded
only by the traffic, not by construction: a port whose queue fills is
slowed and loses nothing. At full rate on every port with every plane
reading (test ``fi_ingress_fullrate``), the ports took 2,993 to 2,997
beats in 3,000 cycles, queue heads were held for 473 cycles by a read of
their bank with a write parked, and no column queue held more than two.

.. list-table:: RAMs of the manager (per instance, operations per cycle)
   :header-rows: 1

   * - RAM
     - Size
     - Read
     - Write
   * - Column bank (16 x ``BANKS``)
     - ``VOQ_CELLS / BANKS`` x 128
     - one plane read
     - one parked chunk, never with the read
   * - Free lane (4, in ``ats_fifo_ram``)
     - ``VOQ_CELLS / 4`` x index
     - one allocation, by the port of the lane's turn
     - one free or build entry
   * - Next cell (4)
     - ``VOQ_CELLS / 4`` x pointer
     - one d2 inside a segment
     - one link, from the slot of the lane's turn
   * - Segment link (2)
     - ``VOQ_CELLS`` x (pointer + 8)
     - one d2 of its sub-list near a segment end
     - one splice onto a live sub-list
   * - Tail
     - ``N_Q`` x 2 pointers
     - one splice
     - one splice
   * - Restart (2)
     - ``N_Q`` x (pointer + 8)
     - one dequeue
     - one splice onto a sub-list with no cell
   * - Head (2)
     - ``N_Q`` x (pointer + 8)
     - one dequeue
     - one d3 of its sub-list

.. list-table:: RAMs of the packer (per port)
   :header-rows: 1

   * - RAM
     - Size
     - Read
     - Write
   * - Open-cell table
     - ``N_Q`` x 169
     - one first transfer or idle close
     - one packet end, group change or idle close, or the clear
   * - Stamp copy
     - ``N_Q`` x 18
     - one sweep visit, skipped when it meets the write
     - with the table

A read that would meet a write of the same entry in the same cycle is skipped,
and the forwarding registers supply the data instead.

Queues
------

A queue is a list of segments, kept as two interleaved sub-lists
(``BM_SUBLISTS``): cell ``i`` of the queue sits on sub-list ``i`` mod 2, so
each link skips one cell. A pending chain is kept the same way. The packer
links every new cell behind the cell two places back in its segment, and
hands a segment over with its first two and its last two cells. Each
sub-list's next cell is then needed only every second dequeue of its queue,
and the table read that finds it may take two cycles, so one queue gives a
cell per cycle with the next-cell and segment-link tables in macros.

.. list-table:: List state
   :header-rows: 1

   * - State
     - Per
     - Contents
   * - List count (flops)
     - queue
     - Cells spliced and not yet past d2, and the same count clamped at two
   * - Turns (flops)
     - queue
     - Sub-list of the next dequeue, and sub-list of the next spliced cell
   * - Stale (flops)
     - queue and sub-list
     - The sub-list's head waits in the restart table
   * - Head RAM
     - queue and sub-list
     - Head cell, cells left in its segment, first cell of its segment
   * - Restart RAM
     - queue and sub-list
     - Like a head, written by a splice onto a sub-list with no cell
   * - Tail RAM
     - queue
     - Last cell of each sub-list
   * - Next-cell RAM
     - cell, in four lanes
     - Cell two places on inside its segment
   * - Segment-link RAM
     - cell and sub-list
     - Like a head: the first cell of a later segment on the same sub-list

Sub-chain ``k`` of a segment joins sub-list (tail turn + ``k``) mod 2 of its
queue, which rotates the segment by the queue's cell count. A sub-list is
live while its last cell has not yet read its next cell, which is the case
when the list count exceeds 1 - ``k``. The splice writes the sub-chain's
first cell into the segment link of a live sub-list's last cell, and into the
restart entry of any other sub-list, whose stale bit it sets. It also writes
both new tails in one word and adds the segment to the count. A segment of
one cell joins one sub-list only.

A splice is registered from the arbiter, reads the tails in the next cycle
(s0), and in the cycle after (s1) writes the segment links or restart
entries, the tails and the counts, and registers the segment notice. A
dequeue runs in four stages:

.. list-table:: Dequeue stages
   :header-rows: 1

   * - Stage
     - Work
   * - d0
     - Request. Reads both heads and both restart entries of the queue, and
       finds its turn and the stale bit of that sub-list
   * - d1
     - Takes the head of the sub-list and registers the response
   * - d2
     - Reads the next cell at a registered address: the next-cell link
       while the cell has more than two cells left in its segment, else the
       sub-list's segment link. Gives the cell back to the list count.
   * - d3
     - Writes the new head of the sub-list, with two fewer cells left, or
       the segment link as it is

The head at d1 is the restart entry when the sub-list is stale, else the new
head from d3 (the dequeue two ahead on the same sub-list), else the head
written in the last cycle, whose read d0 skipped, else the RAM. Dequeues of
one queue alternate sub-lists, so the next dequeue of a sub-list comes two
cycles after the last at the earliest and takes its head from d3. The loop
through the tables is two cycles long: the registered address into the
macros in one, and the macro output, its row multiplexer and the head
selection into the d2 register in the other. A splice that writes the
segment link that d2 reads in the same cycle is forwarded to d3.

The list count gives a cell back at d2, so a splice sees exactly the
sub-lists whose last cell has read its next cell as empty. When a sub-list
runs dry, d2 reads a segment link that no splice wrote, and d3 writes that
word as a head. It is never used: the splice that refills the sub-list comes
after d2 and sets the stale bit, which wins at d1. A dequeue never reads the
restart entry of its own sub-list in the cycle a splice writes it, because
the scheduler hears of a segment only after its splice, and the queues
checker asserts this.

Inside a segment the cells are linked in the next-cell table of the cell's
lane (its two low bits). Each port holds its links in one slot per lane, and
in each cycle lane ``L`` is written from the slot of port ``L`` minus a
rotating turn, so every lane takes one link per cycle and a link waits at
most four cycles. A port whose slot for a lane is still full holds its next
link to that lane in stage W. The first read of a link comes at least six
cycles after the port gave it, because the segment is spliced only after the
beat that made the link has left stage W, and the splice takes four cycles to
reach d0 and two more to reach d2. A link therefore lands before it is read.
The links checker asserts that no link of a cell being read is still in a
slot or being written, and counts the reads asked for one cycle after their
link lands, the closest the pipeline allows. That case needs a link that
waits the full four cycles in its slot, a splice in the next cycle, and a
dequeue as soon as the scheduler hears of the segment.

Each queue has the list count and an occupancy in flops, each with its own
adder. The occupancy follows the cells the ports take for the queue, the
cells a dropped packet gives back and the dequeues, so it includes open and
pending cells. Each port reports at most one cell taken and one given back
per cycle (``packer_bm_count``), and every event is decoded to its queue a
cycle early, so a queue adds at most four and subtracts at most five in a
cycle and no count passes a 520-way multiplexer. The registered over-limit
bit compares the occupancy with the dynamic limit (free cells shifted by
``VOQ_ALPHA_SHIFT``, two cycles old). The class counts and the class
over-limit bits follow the same events. Per-queue flags read by queue number
are padded to a power of two, so each read is a balanced multiplexer.

Every table sits behind ``ats_ram_1r1w``, which maps it by size. At
``VOQ_CELLS`` = 32,768 all of them are macros. At 1,024 the next-cell lanes
(256 x 10 bits) are flops and the others macros. The design is the same at
both sizes.

Host stop
---------

Each queue and each class has a stop flag with hysteresis beside its
occupancy.
The upper level is the limit less ``STOP_MARGIN`` and the lower level is the
registered upper level less ``STOP_HYSTERESIS``, both held at zero and reset
above any count. A queue's bit is its own flag ORed with its class's flag.
The latencies are in the packer chapter of the specification.

Private interface
-----------------

The types are in the ``fi_packer`` section of ``ats_pkg``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir (packer)
     - Type
     - Meaning
   * - ``packer_bm_write``
     - out
     - ``packer_bm_write_t`` per port
     - One chunk or header per column, any cells. A column is written only
       while its ready bit is high.
   * - ``bm_packer_write_ready``
     - in
     - 16 bits per port
     - The column takes a write this cycle
   * - ``packer_bm_link_valid``, ``packer_bm_link``
     - out
     - ``packer_bm_link_t`` per port
     - The cell two places on from a cell the port holds, in its segment
   * - ``bm_packer_link_ready``
     - in
     - 4 bits per port
     - The port's link slot of each lane takes a link this cycle
   * - ``packer_bm_count``
     - out
     - ``packer_bm_count_t`` per port
     - A cell taken for a queue and a cell given back by a dropped packet,
       at most one of each per cycle
   * - ``packer_bm_splice_valid``, ``packer_bm_splice``,
       ``bm_packer_splice_ready``
     - out, out, in
     - ``packer_bm_splice_t`` per port
     - Whole segment (queue, first two and last two cells, length, group).
       The ready is the arbiter's grant, one port per cycle.
   * - ``bm_packer_pool_valid``, ``bm_packer_pool_cell``,
       ``packer_bm_pool_pop``
     - in, in, out
     - per port
     - Head of the free lane whose turn the port has this cycle
   * - ``bm_packer_free_count``
     - in
     - one count
     - Free cells, registered
   * - ``bm_packer_queue_over``, ``bm_packer_class_over``
     - in
     - ``N_Q`` bits, 8 bits
     - Registered admission limits
   * - ``bm_packer_init_done``
     - in
     - logic
     - Pools built

Admission reserve
-----------------

A first transfer is admitted only when the free cells number at least 176, or
the port's spares at least 44. Forty-four cells cover the 39 cells of a
9,216-byte packet starting in the last chunk of a cell, the cells the two
beats in B and C may still take, and the lag of the registered check, and 176
covers that on all four ports at once. Cells move from the free lanes only to
packets in progress, so the free cells always cover what the packets in
progress still need, and nothing else is needed to keep the ports lossless.
A port waits at most three cycles for the turn of a lane that holds a cell.

Checkers
--------

.. list-table::
   :header-rows: 1

   * - Checker
     - Properties
   * - ``ats_fi_packer_chk``
     - tready low before initialization, writes only to ready columns, pops
       only of a valid pool, a cell for every allocation, splice only behind
       its chunk writes and with its header, segment length 1 to 127, stored
       entries with fill 1 to 14 and 1 to 4 ends, close queue and ring bounds,
       at most 40 cells per packet
   * - ``ats_fi_voq_bm_chk``
     - writes only to ready columns, one splice grant per cycle,
       no empty segment or notice, dequeue only of a non-empty queue, response
       at the fixed latency, reads at the plane's phase, beats only in data
       slots, pool plus held plus splices in flight plus queued plus in read
       equals ``VOQ_CELLS``, and a per-cell state that catches a double
       allocation, a dequeue of a free or dequeued cell (so no cell is both
       free and queued) and a free of a cell not dequeued
   * - ``ats_fi_voq_bm_column_chk``
     - write queue bounds, no write lost, a bank never read and written in one
       cycle, never written by two ports, one bank per read
   * - ``ats_fi_voq_bm_queues_chk``
     - heads with cells left, no restart entry written in the cycle a
       dequeue reads it, a count of the dequeues that take a restart entry
   * - ``ats_fi_voq_bm_links_chk``
     - no link written in the cycle its cell asks for it, no link of such a
       cell still in its slot, the closest gap between a link landing and
       its read, and a count and cover of reads one cycle after landing
   * - ``ats_fi_voq_bm_cellbuf_chk``
     - one plane per column pair, a plane's reads eight slots apart, a
       one-hot pair select that matches the beat

Tests
-----

Every test runs in Verilator and in the simulator with the checkers bound. The
packing model in ``fi_ingress_tb_pkg`` is written from the cell format and the
packer chapter: it walks every cell read out of a queue against the packets
sent to it and checks every header field, every byte, the ends, the close
rules, the segment limit, the idle-close window against the segment notice
time, the multicast group, and that ports never interleave inside a segment.
It takes the time a packet end leaves the input slice from a monitor bound into
each port, since a packet waiting for admission sits there with ``tready``
high. The model reports a packet end without a time as an error, which guards
against a Verilator optimization that had dropped the monitor's stores.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``fi_packer_*``
     - Packer with a model of the manager: random column and splice refusals,
       64-byte, 9,216-byte and mixed packets, drops, segment limits 1 and
       above the range, idle close, sparse packets whose idle closes must come
       within one sweep of the limit (``fi_packer_idle_sparse``), an idle
       close behind a stream of one-transfer packets on its port that must
       come within the bound of the packer chapter
       (``fi_packer_close_stream``), queue and class limits, an empty pool,
       reset in mid-traffic. Every phase checks
       per queue that the cells taken less those given back equal the cells
       spliced, that the dropped cells reported equal those given back, and
       each drop reason against the packet's fault.
   * - ``fi_voq_bm_*``
     - Manager driven at its packer port with cells in random column order:
       contents and order per queue, queue and class occupancy counted from
       the cells taken, limit bits and every stop bit against a model,
       back-to-back dequeues of one queue, a dequeue chasing every splice onto
       its queue, full-rate writes and reads, reads of two cells whose
       sixteen chunks all wait behind reads of their bank, one cell's in the
       bank stages and the other's in the queues (``fi_voq_bm_forward``),
       reset in mid-traffic, one queue filled and dequeued at one cell per
       cycle (``fi_voq_bm_stream``), every queue dequeued in turn at one cell
       per cycle (``fi_voq_bm_interleave``), the free list emptied and filled
       again (``fi_voq_bm_freelist``), and a link read one cycle after it
       lands (``fi_voq_bm_linkslot``), driven directly: one three-cell
       segment at a time goes to an empty queue, with its link given when
       its slot wait is one to four cycles and the splice one to three
       cycles after it, so every pairing comes up whatever the seed and the
       starting state
   * - ``fi_voq_bm_full_*``
     - The same tests at ``VOQ_CELLS`` = 32,768 and ``NUM_FI`` = 64 (520
       queues), in Verilator only
   * - ``fi_ingress_*``
     - Packer and manager with a scheduler model and a plane model: directed,
       mixed, 64-byte packets packed up to four to a cell, 9,216-byte packets,
       every port at full rate, a queue held at its limit, an empty free list,
       one port alone filling more than a quarter of the buffer
       (``fi_ingress_shared``), drops, idle close, reset in mid-traffic, and a
       random run at ``NUM_FI`` = 64. Every drain ends with every queue and
       class count at zero.

The full-rate test (``fi_ingress_fullrate``, ``NUM_FI`` = 4,
``VOQ_CELLS`` = 8,192, eight planes) measured 2,993 to 2,997 beats in 3,000
cycles on the four ports with the buffer shared. In ``fi_ingress_small``,
64-byte packets to random queues filled cells with up to four packets each.
In ``fi_ingress_shared``, port 0 alone held 851 of 1,024 cells, stopping at
the 176-cell reserve.

At fabric level, ``fabric_stop_honoured`` kept 0.9984 of the idle flow's rate over 60,000 cycles
with the host meeting ``tready`` low for at most one cycle in a row, ``fabric_voq_port_share`` held at
least 528 cells for one port, and ``fabric_host_drops`` compares the drop
counters of every port and reason, and the VOQ cell counters, with the
traffic sent. The stop and port share tests also run in the four-state
simulator (``fabric_stop_honoured_sim``, ``fabric_voq_port_share_sim``).

Hand-planted faults, each applied to a copy of one file and never to the
product, were run against the listed test. These are deliberate test bugs.
The faults of the manager's lists were run on the single-list design that
the sub-lists replaced, and have not been run again on the sub-lists. The
faults of the columns were run before the bank stages and the registered
reads, and have not been run again on them.

.. list-table::
   :header-rows: 1

   * - Fault
     - Test
     - Result
   * - No forward of the head from the dequeue one cycle ahead
     - ``fi_voq_bm_backtoback``
     - caught by ``ats_fi_voq_bm_queues_chk``
   * - Column writes ignore the read's bank
     - ``fi_voq_bm_fullrate``
     - caught by ``ats_fi_voq_bm_column_chk``
   * - Pair select shifted by two beats per data slot
     - ``fi_voq_bm_random``
     - caught by ``ats_fi_voq_bm_cellbuf_chk``
   * - No read forward from a column write queue
     - ``fi_voq_bm_forward``
     - caught by the testbench
   * - ``cont`` never set on a continuation cell
     - ``fi_packer_random``
     - caught by the model
   * - No forward from the last table writes
     - ``fi_packer_small``
     - caught by the model
   * - Segment limit compared with ``>``
     - ``fi_packer_limits``
     - caught by the model
   * - Table written on a dropped packet
     - ``fi_packer_drops``
     - caught by ``ats_fi_packer_chk``
   * - Splice of a queue with one cell taken as empty
     - ``fi_ingress_random``
     - caught by ``ats_fi_voq_bm_queues_chk``
   * - Held count not reduced at a splice
     - ``fi_voq_bm_random``
     - caught by ``ats_fi_voq_bm_chk`` (conservation)
   * - Drops at a first transfer not counted
     - ``fi_packer_drops``
     - caught by the testbench
   * - Queue limit ignored at admission
     - ``fi_packer_admission``
     - caught by the testbench
   * - Idle limit halved in the sweep and the recheck
     - ``fi_packer_idle_sparse``
     - caught by the model

Halving the idle limit in only one of the two places changes nothing, since
the sweep and the recheck in stage C each hold a close back. Before the sparse
test was added, the doubled fault went unnoticed, because the idle closes of
the other tests come well after the limit.

Limits and what is not built
----------------------------

* The bank conflict bound depends on the traffic, as described above. Only
  ``fi_voq_bm_forward`` drives reads at one bank, and for one frame only.
* The cells of a packet in progress are counted to its queue as they are
  taken, and the stop levels and limits see them two to four cycles later.
* A dropped packet that had taken cells holds its port's next drop for up to
  42 cycles while its cells leave the queue's count.
* Spares stay with their port until it allocates again, and are not returned
  to the pool.
* An idle close can take one cycle from a port sending only one- and
  two-transfer packets.
* In ``make synth`` at ``NUM_FI`` = 64 the manager misses 450 MHz by
  25.3 ps at ``VOQ_CELLS`` = 1,024, inside the queue unit, and by
  186.1 ps at 32,768 cells, inside the free pool and the queue unit. No
  path of the cell buffer has less than 200 ps of slack at either size.
  The figures are in the timing design note.
* The packer meets 450 MHz in ``make synth`` at ``NUM_FI`` = 64 (155,987
  cells, 44,544 um2) with 103.5 ps from stage B's close bit into stage C's
  idle flag, and its layout estimate meets by 7 ps.
* The cell CRC raised the packer from about 29,000 to 43,000 um2, mostly in
  the chunk terms of stage C.
* The manager's pools and lists have a bounded proof (see the formal
  design note). The packer has none.
