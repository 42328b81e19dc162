FI resequencer and egress design
================================

The egress path of the FI writes the cells of its plane links into one egress
buffer as their beats arrive, keeps those that pass the cell check, puts the
cells of each unicast flow back in order, rebuilds packets per flow or per
multicast plane, and sends them on the four host ports.
It is two units. ``ats_fi_egress`` takes the plane links, owns the buffer, the
reassembly and the host ports, and instantiates ``ats_fi_reseq``, which owns
the order of the cells. The port between the two is private to them, so the
top connects ``ats_fi_egress`` only. The behaviour at the ports is specified in
the FI egress chapter of the specification, and this note covers how it is
built.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``ats_fi_egress``
     - The parts below, the initialization done signal and the events
   * - ``ats_fi_egress_write``
     - Per-plane staging, write slots, header checks and the write tracker
   * - ``ats_fi_egress_alloc``
     - One free list per bank, the bank of each write, final read grants and
       the frees
   * - ``ats_fi_egress_buffer``
     - The slice RAMs and the read trackers
   * - ``ats_fi_egress_read_arb``
     - Up to two read visits a cycle from the four host ports
   * - ``ats_fi_egress_reasm``
     - Cell header store, per-context reassembly, the chains and the enqueue
       FIFO
   * - ``ats_fi_egress_queue``
     - Thirty-two port and class queues of descriptors
   * - ``ats_fi_egress_walk``
     - Per port: class choice and the walk of a descriptor's cells
   * - ``ats_fi_egress_pack``
     - Per port: return slots, repacking into words, the word FIFO and the
       AXI4-Stream master
   * - ``ats_fi_egress_account``
     - Unicast occupancy, multicast counts and pause, credit end merge
   * - ``ats_fi_reseq``
     - The parts below, the clearing sweep and the output merge
   * - ``ats_fi_reseq_store``
     - Tails, links, the two head banks and the busy, fresh and link flags
   * - ``ats_fi_reseq_append``
     - The unicast append pipeline and its repair
   * - ``ats_fi_reseq_release``
     - The release engine: its stages wired together, the capture of a loaded
       flow and the loss FIFO
   * - ``ats_fi_reseq_queue``
     - The loaded flow queue and the pick of its head entry
   * - ``ats_fi_reseq_active``
     - The active flow, its pick and pops, its turns and the link reads
   * - ``ats_fi_reseq_expect``
     - The expected-number copies
   * - ``ats_fi_reseq_load``
     - Wake requests, the skip FIFO, the candidate and the load stage of the
       release engine
   * - ``ats_fi_reseq_writeback``
     - Write-back of a flow leaving the engine's active slot
   * - ``ats_fi_reseq_sweep``
     - The loss sweep, the block and report RAMs
   * - ``ats_fi_reseq_mcast``
     - Multicast contexts, epochs, timeouts and the multicast event FIFO

Types private to the pair are in ``ats_fi_egress_pkg``, among them the
structs that pass between the stages of the release engine (the flows it
holds and those leaving it, the issued flow and its load, a merged skip and
the expected-number writes). The state of a flow in the engine, with its
heads, and the functions that merge new heads and links into it are there
too, because the queue and the active flow share them. That state keeps a
head for each of eight planes, and a build with four planes keeps the upper
four invalid. The shared package has
a section for the source reports and discard notes that come from the credit
scheduler and for the event pulses.

Ports
-----

.. list-table:: ``ats_fi_egress`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``frame``
     - in
     - ``frame_t``
     - Taken by convention, not used
   * - ``cfg``
     - in
     - ``fi_cfg_t``
     - ``node_id``, ``plane_enable``, ``port_map``, ``egress_weight``,
       ``loss_timeout``, ``mcast_timeout``, the four multicast thresholds
       and ``total_limit``
   * - ``link_egress_beat_valid``, ``link_egress_beat``
     - in
     - logic, ``cell_beat_t`` per plane
     - ``rx_beat_valid`` and ``rx_beat`` of each plane link
   * - ``link_egress_cell_good``
     - in
     - logic per plane
     - ``rx_cell_good`` of each plane link, read with the last beat
   * - ``link_egress_up``
     - in
     - logic per plane
     - The plane link is UP, for loss rule 2
   * - ``fi_host_t*``
     - out, in
     - as the interface specification
     - The four host port masters
   * - ``egress_credit_end_valid``, ``egress_credit_end``
     - out
     - logic, ``credit_end_t``
     - One credit end a cycle: a unicast cell written or dropped, or a
       declared loss
   * - ``egress_credit_held``
     - out
     - 8 x 16 bits
     - Unicast cells held in the buffer per class
   * - ``credit_reseq_status_valid``, ``credit_reseq_status``
     - in
     - logic, ``source_status_t``
     - Next sequence number reported by a source for one class
   * - ``credit_reseq_discard_valid``, ``credit_reseq_discard``
     - in
     - logic, ``source_discard_t``
     - Discard entries, one or two numbers of one flow
   * - ``egress_link_paused``
     - out
     - 8 bits
     - Multicast pause per class for ``tx_local.paused`` of every link
   * - ``session_egress_flush_valid``, ``session_egress_flush_source``,
       ``egress_session_flush_ready``
     - in, in, out
     - logic, ``FI_ID_WIDTH`` bits, logic
     - Flush of one source, held until taken
   * - ``session_egress_source_open``
     - in
     - ``NUM_FI`` bits
     - Sources whose cells are taken
   * - ``init_done``
     - out
     - logic
     - The clearing sweeps are done
   * - ``events``
     - out
     - ``fi_egress_events_t``
     - One-cycle pulses for the statistics and the error bits
   * - ``class_events``
     - out
     - ``fi_class_stat_t``
     - Per-class events for the class counters

The private port carries a ``reseq_cell_t`` for every cell written (cell
number, plane, type, source, class, sequence number, epoch and segment flags)
and returns a ``reseq_release_t`` for every cell in context order, with flags
for cells missing before it and for a cell to free unused. A release without a
cell closes a context's open packet. Declared losses come back as
``credit_end_t`` with a ready, because they give way to the credit ends of the
write.

Cell write
----------

Each plane's beats enter an eleven-entry flop FIFO with the check flag. Plane
``p`` may start a cell in cycles ``p`` mod 8 of a free-running counter, so the
cells of several planes start their writes in different cycles. A cell starts
only once its second beat is staged as well. A cell may pause for one cycle at
the control slot, and this keeps each later beat ahead of its pop. A cell
whose first beat arrives in cycle ``a`` starts by ``a + 10``, and its beats
leave the FIFO one a cycle from then. The bound checker asserts that the
staging never refuses a beat.

In the start cycle (stage W) the header of beat 0 is checked and a cell is
allocated. The write tracker takes beat ``b`` from the same FIFO in cycle
``s + b`` and writes it into slice ``b`` in cycle ``s + 1 + b``, and carries
the cell's record along. With the last beat, in cycle ``s + 7``, the check
flag decides. A cell that passed goes to the resequencer, its header fields to
the header store and its credit end to the account in cycle ``s + 8``. A cell
that failed becomes its plane's spare: the next cell of that plane is written
into it rather than into a new one, so a failed cell needs no free port. A
read in the spare's bank gives way to that write.

Egress buffer
-------------

The buffer is ``EGRESS_CELLS / 256`` banks (sixteen at 4,096 cells) of eight
256-bit slices, each slice
an ``ats_ram_1rw`` of 256 rows (one ASAP7 256x256 macro). A cell is a bank and
a row, and its beat ``b`` is in slice ``b``. A write or a read that starts in
cycle ``s`` uses slice ``b`` in cycle ``s + 1 + b``, so accesses that start in
different cycles never meet, and accesses that start together meet on every
slice. Per cycle one write and up to two reads may start, in three different
banks. The free cells of a bank are a bitmap, set at reset. Each bank offers
one free row from a register, with a has-free flag beside it, so the choice
of the write's bank starts from flops. The row is found a cycle ahead, in two
steps of sixteen, among the free rows other than the one offered and the one
taken in the last cycle. A write takes the offered row and loads the one
found, and a bank with nothing to offer searches every cycle. A free sets its
bit, so any number of frees fit in a cycle, and the freed row can be offered
from the cycle after. A written row leaves the bitmap a cycle after the
write. Each bank holds that row decoded in a register of its own, so no
register reaches every bitmap. A read gives way whenever the plane of the
write slot has a beat staged, even if no cell starts or the header check then
drops it, and is tried again.

Two read streams are needed because the four host ports can together drain
256 bytes a cycle while a cell holds 240, and because a packet that starts
after other data in its first cell makes that cell be read again. With one
read a cycle the ports fall behind at full load. The reads are chosen a cycle
ahead, in different banks. The write then takes the first bank at or after a
rotating pointer that has a free cell and no read, or the first such bank
below it. The pointer is kept as a mask of the banks at or after it. Only when every free cell is in a
read's bank does that read give way (the later one first), and the port
retries it in the next cycle. That needs the other banks completely full.

Resequencer
-----------

A list is a flow (source FI and class) and a plane, 4,096 lists at full size.
Its cells are linked in plane order through the node RAM, which is indexed by
cell and holds the next cell and its sequence number. The tail RAM holds the
last cell of each list. A flop per list says whether the list holds cells
(busy), and a flop per cell whether its link has been written.

The head of a list is written by two parties, the append pipeline for a cell
into an empty list and the release engine when it moves a head on. Each has
its own bank of head RAMs (one per plane, indexed by flow), and a fresh flag
per list says which bank is newer. A load reads both banks and picks.

Append (stages A0 to A2). The cell is registered before A0 in two copies. The
list index that addresses the tail RAM is one, and it is zero when no cell
arrives so that synthesis keeps it apart from the other, which feeds the busy
lookup, the link flag decode and the later stages. A0 reads the tail and the
list's busy flag, and decodes the new cell's number for its link flag. A1 links the cell behind the
tail, or makes it the head of an empty list, and clears the cell's own link
flag. The old tail's link flag is set a cycle after the node write, from a
decode registered in two parts like the clear, because a decode of the tail
RAM's data into 4,096 flags in one cycle does not meet the clock. The reads of
the link flags match that set in flight, so every flag reads as it would had
it been set with the write. A2 registers the new head for the release engine and the head banks,
writes the tail, and repairs the one race of the scheme: when the release
engine pops a list's last cell in the cycle of a link onto it, or the next, the
busy flag is cleared one cycle late and the link is lost. A2 compares the
engine's report of such pops with the last two links and makes the linked cell
a new head instead. Two appends to one list are eight cycles apart, because one
plane starts at most one cell per eight cycles, so the late tail write is never
read early.

Release engine. Each head in the engine carries whether a cell has been
linked behind it. Heads that are loaded look up the link flags a cycle after
their read, from registers, and heads that are held note every link made
behind them. A queued flow takes those flags in the cycle after it was
pushed, which is also the first cycle in which it can be taken. A new head
that may be released wakes its flow a cycle later, unless a stage loading
the flow holds it already. A registered round-robin tree over the wake flags
and a small FIFO of loss declarations offer one candidate a cycle into a
register. Flush requests come first, then skips, and a wake takes no room
while a skip or flush waits. The next cycle decides the candidate, and the
cycle after reads the expected number and the eight heads. A loaded flow
with no head, no skip it can apply and no flush is dropped, and the others
wait in a three-entry queue. A queued flow whose heads are all ahead of its
expected number leaves as soon as it is active.

The active flow's state is in registers. Each cycle it releases the head
whose number is the expected one (or drops a head behind it), and the popped
cell's link is read. In the next cycle the link's data gives that list's
next head. Only one head can hold the expected number, so the next head wins
when it holds it, and the other heads are picked from registers alone. One
list can therefore release in consecutive cycles, and the engine releases
one cell a cycle, back to back from one flow and from one list. A new head
joins the active flow after its pick, so it is picked from the next cycle.

The node RAM is kept in two copies with the same writes. The chain copy is
read at the next head, straight from the link data, in every cycle in which
that head may be popped, before its number is compared and its link flag
looked up. The pick copy is read at a held or queued head that has a link,
from registers. The pop then chooses which copy's data gives the following
next head. The loop from the node RAM data back to its read address
therefore holds only the choice of copy and bank and the bank decode. A
chain read of a cell whose link is written in the same cycle is skipped,
because that head has no link yet and its data is never used. A next head
that is popped in its first cycle takes its link flag from a lookup on the
link data. One that stays held takes the flag a cycle later from a lookup of
its registered cell, like a loaded head.

A flow that has nothing left is written back to the head and
expected-number RAMs two cycles after it left, and its fresh flags are cleared
in the cycle after that. It is not loaded again until then. Releases go
through a register into a four-entry output FIFO, and a pop is made only while
the FIFO has room for it.

Turns. The candidate register holds a request until it is decided, and the
arbiter moves on only from a wake that enters the register, so every woken
flow is loaded once per round of the arbiter. A wake that finds a skip or a
flush waiting gives way to it and keeps its flag for the next round. A skip
of the active flow, or of a queued flow, is merged into that flow's state
and applied once the flow has no head to release. The active flow gives up
its slot after four releases while another flow is queued, at once while a
queued flow carries a skip, and in the cycle after a flush, or a skip that
found the queue full, could not be taken. It gives up the slot in place of a
pop, the flow taken from the queue pops in that cycle, and the flow is
written back as on any leave and woken again if it still has a head. A flow
with a skip it can apply, or a flushed flow, keeps its slot. A declaration
therefore waits for at most three queued flows of one release each, and a
flow whose expected cell has arrived waits for at most one turn of each other
woken flow, unless a skip or a flush takes its round.

Loss sweep. One flow is visited per cycle. A flow with cells waiting is blocked
on its expected number, and the block RAM keeps that number and the cycle of
the first visit that saw it. A visit declares the number lost, by pushing a
skip into a two-entry FIFO toward the engine, when the report RAM holds a next
number ahead of it and one of these holds: the discard RAM names it, every enabled plane link is
healthy and every enabled plane's list of the flow holds a cell, or a later
visit finds the same number after ``loss_timeout``. A plane link is healthy
once it has been UP for ``loss_timeout`` cycles without a break. The engine
applies a skip only if the flow still waits on that number and no head holds
or passes it, so a declaration never comes from an old deadline or a stale
list. A declaration is never dropped. One that finds the skip FIFO full
stalls the sweep, which reads the same flow again two cycles later. The
writes of the stalled visit stand, because the second visit decides the same
way on them. The engine merges a skip into a flow it holds, or keeps it
until a flow being loaded or written back is free, rather than dropping it,
because the sweep would send it again only a sweep period later. The discard RAM keeps the latest entry of each flow, and
a visit removes numbers that the flow has passed and numbers ``total_limit``
or more ahead of the expected number, which it reports as ``discard_outside``.
That cleaning write is registered and lands a cycle after the visit's check,
so the note update ends in a flop rather than at the RAM. It wins over an
entry that arrives in the cycle it lands. Only a second visit of the same flow
after a stall can read the flow in that cycle, and it takes the write by
bypass.

Flush. A flush of source ``s`` is taken while none runs. It sets the flushed
flags of the source's eight flows, one flop per flow, which a report of the
flow clears. The write drops the source's cells from the next cycle, and the
credit ends of the source are held back at the output of the account while
the flush runs or the source is closed, which covers the credit ends already
in the write registers and the losses in the loss FIFO. After a settle time
of eight cycles, which brings the cells already past the write into their
lists, the controller offers a flush request for each of the eight flows to
the engine, ahead of skips and wakes. A request waits while the engine holds
the flow. A flushed flow in the engine picks every head as stale, so its
cells are released with the drop flag and freed by reassembly. When it has
no head left it leaves with a close, a release without a cell and with the
gap flag, which discards the open packet of its reassembly context, and it is
written back with expected number 0. A skip of a flow whose flushed flag is
set belongs to the old session and is dropped at the candidate. A sweep visit
of a flushed flow sees no report, so it declares nothing, and clears the
flow's block and discard entries. The multicast contexts close every open
segment of the source as they would on a timeout, without counting one, and
forget its epoch when the flush ends. The flush ends once all eight flows are
closed, the sweep has passed the source's flows after the start, and no
segment of the source is open.

Multicast. Cells are checked a cycle after they are written. Each plane has a context in flops (open segment, next number,
source and class, idle counter) and each source its latest epoch. A multicast
cell is checked in the cycle it is written and gives one event into a FIFO of
``EGRESS_CELLS + NUM_PLANES + 1`` entries, the last for the register
before it. Every entry but a timeout holds a
distinct buffer cell, and a plane has at most one timeout waiting per segment
start. Unicast releases and multicast events take turns at the output.

Each plane also keeps the latest cut note (source, class, first number, span
to the discarded number, age). A note breaks its plane's segment through the
timeout path, so the break is one more event in the same FIFO, and the plane
that a note names is compared in flops each cycle, with one 12-bit subtraction
and two compares per plane.

Reassembly
----------

Stage R0 reads the context (520 contexts at full size, 512 flows and one per
plane) and the cell's header fields, and stage R1 registers them. Stage R2
splits the cell into pieces: a continuation of the open packet, whole packets,
and a trailing packet start.
The whole packets that complete in the cell, with the open packet they may
complete, form one run descriptor named by the cell. A broken open packet
gives a discard descriptor named by its last cell, whose visits only free
cells. A context is written back in R2. It is forwarded to R1 when the next
event is for the same context, and to R0 when the event after that one is. R2
links the cell into the context's chain (two copies, one for each pair of host
ports) while a packet is open.

A cell is freed by the visit of its last piece. Run visits free every cell but
the last, and the last when nothing follows the run in it. Cells that carry
only pieces of a discarded packet, dropped cells and malformed cells are
freed by reassembly directly.

The enqueue FIFO holds 16 descriptors and takes two a cycle, so a discard and a
run of one cell enter together. It drains at one descriptor a cycle.
Reassembly takes an event only while the FIFO has room for two descriptors of
each event in R1 and R2 and of the new one, and the direct free FIFO (eight
entries) has room for one free of each.

Host ports
----------

Descriptors are registered as they leave reassembly, and wait in 32 linked
lists (port and class) over a descriptor RAM and a link RAM indexed by
descriptor. Port ``p`` dequeues in cycles ``p`` mod 4. The tail of a
descriptor's queue is looked up as it is registered, past the push ahead of
it, so both RAM write addresses come from registers of their own. The queue is
registered one-hot for the head and tail updates, and a flag per queue says
whether its head is its tail, which decides a pop of the last descriptor.

The walker of a port keeps one descriptor ahead. Classes 7 and 6 go first,
then deficit round robin over classes 0 to 5, with a quantum of the class
weight times 32 chunks. The walker reads the chain one link per two cycles
ahead of its visits, and asks for a read visit per cell. A visit of a cell is
asked only after the cell's link has been read, so a freed cell has no link
left to read.

A data visit fills one of four return slots of eight beats. A slot is free
again once its chunks are taken and its last beat has arrived. The repacker
takes up to eight chunks a cycle from the oldest slot into a queue of twelve
chunks, each marked with its packet start, end, valid bytes and length, and
takes one word a cycle out of it, a packet end closing the word. The room
for the chunks taken is the queue as it stood at the start of the cycle, so
the take does not wait for the word choice. Words wait in a 32-word FIFO.

A packet starts only when the FIFO holds ``min(W, W/16 + 12)`` of its words,
``W`` being its length in words, counting only words pushed five or more cycles
ago because the FIFO needs up to five cycles to bring a word to its output.
The ``W/16`` covers a port that gets one read in four cycles of 15 chunks
against 16 chunks drained, and the twelve words cover the read latency and a
first cell with little of the packet. The bound checker asserts that no packet
has a gap, and the stress test backs up all four ports and releases them
together.

Counters and pause
------------------

``ats_fi_egress_account`` counts the unicast cells held per class for the
credit scheduler, and the multicast cells held in all and per class.
Reassembly tells it, with the class, each multicast cell that joins an open
packet and the cells of a packet that completes or is discarded, so the cells
of whole packets of a class are its cells held less its open ones. Each class
has its own pause flag on that count, and one flag on the total pauses every
class. The full flag that drops multicast is registered. Credit ends of the
write go first, and a declared loss waits for a cycle without one.

The class events are registered in the top of the egress: cells freed by a
data visit (two a cycle at most, so two bits per class), packets discarded at
reassembly, losses as they leave the loss FIFO and multicast cells dropped for
room, each with its class. The write reports quiet drops and multicast drops
for room, and the sweep reports discard numbers outside the window.

RAMs
----

.. list-table:: RAMs at full size, and their accesses per cycle at most
   :header-rows: 1

   * - RAM
     - Size
     - Accesses per cycle
   * - Buffer slices
     - 128 of 256 x 256, ``ats_ram_1rw``
     - One: the write or one of the two reads that reach it
   * - Header store
     - 4,096 x 55, ``ats_ram_1r1w``
     - One write (cell write), one read (R0)
   * - Context RAM
     - 520 x 67
     - One read (R0), one write (R1 or clearing)
   * - Chain RAM, two copies
     - 4,096 x 12 each
     - One write each (R1), one read each (walkers of a port pair, alternate
       cycles)
   * - Descriptor RAM
     - 8,192 x 58
     - One write (enqueue), one read (dequeue)
   * - Queue link RAM
     - 8,192 x 13
     - One write (enqueue), one read (dequeue)
   * - Word FIFOs, four
     - 32 x 544 each, in ``ats_fifo_ram``
     - One write, one read
   * - Tail RAM
     - 4,096 x 12
     - One read (A0), one write (A2)
   * - Node RAM, two copies
     - 4,096 x 24 each
     - One write each (A1), one read each (chain and pick reads of a pop)
   * - Head RAMs, two banks of eight
     - 512 x 24 each
     - Set bank: one write (new head), one read (load). Write-back bank: one
       write (flow leaving), one read (load)
   * - Expected number, three copies
     - 512 x 13 and two of 512 x 12
     - One write (flow written back or clearing), one read each
   * - Multicast event FIFO
     - 4,105 x 25, in ``ats_fifo_ram``
     - One write, one read
   * - Report RAM
     - 512 x 13
     - One write (report or clearing), one read (sweep)
   * - Block RAM
     - 512 x 30
     - One read and one write (sweep or clearing)
   * - Discard RAM
     - 512 x 26
     - One read (sweep), one write (entry, sweep or clearing)

Every read of an address written in the same cycle is bypassed, and the
append read of an expected number is made a cycle after its request so that
its match with the write is known from registers. Flop arrays are the busy and
fresh flags (4,096 each), the link flags (4,096), the wake flags (512), the
free bitmaps (sixteen of 256), the staging (eight of 11 x 259) and the return
slots (four ports, each eight arrays of 4 x 256, one per beat).

Timing
------

Both units are written for 450 MHz. Every figure in the table was measured
by ``make synth`` at ``NUM_FI=64`` and the earlier 2,048 egress cells, the egress
through ``rtl/fi.f`` and the resequencer through ``syn/synth_fi_reseq.f``.
Area is in um2 and slack in ps. The rows marked before were measured on the
design as it stood before the changes below. The layout estimate that
synthesis prints meets the clock by 11 ps for the egress and 3 ps for the
resequencer, where the latest path runs from the loss sweep to its
``discard_outside`` output. The egress row was measured before the
resequencer took turns.

.. list-table:: Synthesis
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Area
     - Worst slack
     - Worst path
   * - ``ats_fi_reseq``, before
     - 93,994
     - 16,068
     - 56,290.3
     - 86.9
     - Block RAM of the loss sweep, through the age compare, to the skip FIFO
   * - ``ats_fi_reseq``
     - 93,655
     - 16,132
     - 56,412.2
     - 29.2
     - Expected number of the active flow, through the stored pick and the
       link read address, to the registered release
   * - ``ats_fi_egress``, before
     - 557,217
     - 116,506
     - 337,468.8
     - -316.1
     - Taken row of a bank, through the free search and the read grants, to
       a walker's look-ahead register
   * - ``ats_fi_egress``
     - 591,007
     - 121,199
     - 342,980.8
     - 13.8
     - Block RAM of the loss sweep, through a declaration that finds the skip
       FIFO full, to the sweep's visit register

Each of these changes keeps the behaviour at the units' ports, except where
the specification now says otherwise:

* Each bank of the allocator offers a free row from a register with a
  has-free flag, found a cycle ahead, so the choice of the write's bank and
  the read grants start from flops. The rotating bank pointer is a mask of
  the banks at or after it.
* The reads give way whenever the plane of the write slot has a beat staged,
  so the staging's read of the header is off the grants.
* The walker's class rotation takes the first weighted class after the
  current one from a mask, and each port's dequeue is registered before the
  queues.
* The repacker finds the packet boundaries of every chunk position when a
  header arrives and keeps them per return slot. It places the chunks taken
  behind the queue by the registered count and shifts the whole by the word
  sent, and its room is the queue as it stood at the start of the cycle.
* The loss sweep computes the age of a block and compares it with the
  timeout in prefix networks, and its declarations go through a two-entry
  FIFO.
* The release engine keeps a loaded flow that has any head and leaves the
  sequence compares to the pick, and the link RAM's read address has a
  multiplexer of its own.
* Each queued flow keeps the marks of its heads that hold or lie behind its
  expected number, set at its load and at each new head, so the pick of the
  queue head needs no compare. The link read enable is built per source of
  the pop, and the leave of the active flow is decided from its stored pick
  alone, so the link read reaches neither through the take. The stale drop
  and loss declared events leave the resequencer through registers.
* The frees are registered before they reach the free bitmaps.

At 4,096 cells the egress first missed the clock by 1,455.0 ps (700,704
cells), where paths that met at 2,048 cells drove twice the loads. It now
meets by 25.6 ps in ``make synth`` (720,758 cells, 148,574 registers, area
586,951.3), and its layout estimate by 7 ps, with the worst path from the
loss sweep's discard RAM through the note update to the registered cleaning
write. The resequencer alone at 4,096 cells meets by 76.7 ps (123,890 cells),
and its layout estimate by 6 ps. Each fix below keeps the behaviour at the units' ports, and the
figure after each is the miss it was made against:

* The link flag of an old tail is set a cycle after the node write, from a
  registered decode, with a compare on the flag reads for the set in flight
  (1,455.0 ps).
* The node RAM is four banks of 1,024 cells, each with a read address of its
  own that is zero while another bank is read (344.8 ps).
* The append reads the tail a cycle ahead of A0, straight from the input
  registers, and registers the tail in two copies, one for the node write
  and the link flags and one for the release engine's compares (1,450.4 ps,
  then 419.9 ps).
* The descriptor and queue link RAMs are eight banks of 1,024 descriptors,
  each with write address registers of its own and a gated read address
  (175.5 ps), and then with write data registers of its own (171.3 ps,
  the write data of the descriptor RAM into all its macros). The egress
  then missed by 126.0 ps in the release engine's link read loop, which the
  bank choice of the node RAM data lengthens.
* The node RAM is kept in a chain copy and a pick copy, and the chain copy
  is read at the next head straight from the link data, before its compare
  and its link flag lookup (126.0 ps, and 24.7 ps in a later run of the same
  sources, whose worst path was the loaded heads' link flags).
* The link flags of loaded heads, and of a next head from the link read that
  stays held, are looked up a cycle after the head is read, from registers
  (11.4 ps, the next head's flag into the active flow's state). The header
  store's copy of the written cell is cleared between cells, so that
  synthesis keeps it apart from the copy whose multicast flag starts the
  tail read (8.2 ps).
* The walker adds each class's own quantum to its deficit, so the sum does
  not wait for the class choice (19.1 ps). The charge of a response's chunks
  is then a prefix subtract, because the chunk count comes late from the
  descriptor RAM (109.7 ps in the next run).
* The loss sweep registers its cleaning write of the discard RAM, which
  lands a cycle after the check (the path of -20.4 ps at 2,048 cells).

Earlier, the resequencer had missed the clock by 87.1 ps in the loss sweep's
age compare, and before that by 1,567.6 ps (73,961 cells at 1,024 egress
cells) and the egress by 1,754.4 ps and then 1,259.8 ps. The
fixes then registered the new heads, the write-back, the wake requests, the
RAM write addresses, the releases before the output FIFO, the append input,
the reassembly context and the queue tails, and split the return slots of a
port into one array per beat.

Assertions
----------

``ats_fi_reseq_chk`` checks the release and loss handshakes, that nothing
leaves during initialization, that every release of a flow carries its next
expected number against a model of its own (so nothing is released out of
order or twice) and every dropped cell lies behind it (a flushed flow starts
again from 0, and its drops are not checked against it), that a flush close
comes alone in its cycle and leaves no list of the flow busy, that the active
flow holds heads only of busy lists, that two new heads in a cycle are on
different planes, that the multicast event FIFO never fills, and that a loss
is declared only below the source's last report. The bound checker of the
formal properties, bound in simulation too, models the flush the same way.

``ats_fi_egress_chk`` checks on each host port the AXI4-Stream hold rules,
``tkeep`` contiguity and fullness, ``tuser`` steady inside a packet and no gap
inside a packet, no transfer during initialization, the cell framing of every
plane link with at most one idle cycle inside a cell and that the staging
never refuses a beat, that a cell is allocated only while free and a spare is
reused only while held, freed only while held and read only while held, that a write
and the reads that start with it, and two reads, use different banks, the
enqueue FIFO depth and the unicast count. The common checkers cover the FIFOs,
the arbiters and the RAM wrappers inside.

Verification
------------

The resequencer testbench (``dv/unit/fi_reseq``) plays the egress side: it
hands out cell numbers, presents cells at the plane write slots with per-plane
skew, and checks every release against an order model and the multicast rules
written in the testbench. The egress testbench (``dv/unit/fi_egress``) builds
cells from packets as the packer would, sprays unicast cells over the planes
and multicast segments on the plane of their group, drives the plane links and
checks every packet on the host ports byte for byte, with the packets a lost
cell touches expected to be discarded.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - What it runs
   * - ``fi_reseq_unicast``
     - 12,000 cells of 32 flows over four planes with random skew
   * - ``fi_reseq_wrap``
     - 4,200 cells of one flow through 4,095 while 4,090 is held back
   * - ``fi_reseq_back_to_back``
     - One flow behind a held cell, three cells a plane in a row, all ready
   * - ``fi_reseq_mcast``
     - Segments on every plane with skipped cells, old epochs and lost tails
   * - ``fi_reseq_loss``
     - Lost cells declared after the timeout, none without a report, a late
       copy dropped
   * - ``fi_reseq_discard``
     - Lost cells, one or two to a discard entry, declared within two sweep
       periods with loss rule 2 off; an entry for a passed number declares
       nothing; an entry with numbers ``TOTAL_LIMIT`` and 2,000 ahead is
       counted once as outside the window and declares nothing, and one just
       inside it is not counted
   * - ``fi_reseq_lists``
     - Lost cells passed by every plane, declared within two sweep periods;
       a plane with no later cell, and a plane link that went down and came
       back, each hold the declaration to the timeout
   * - ``fi_reseq_all_wide``
     - All of the above at eight FIs and eight planes
   * - ``fi_egress_traffic``
     - Unicast and multicast, 64 to 9,216 bytes, random ``tready`` on all
       ports
   * - ``fi_egress_packing``
     - Short packets several to a cell, 9,216-byte packets, cells filled
       exactly
   * - ``fi_egress_loss``
     - Lost cells among 300 to 400-byte packets, which mostly carry one
       packet's tail and the next one's head, and lost middle cells of long
       packets, unicast and multicast
   * - ``fi_egress_shares``
     - One port backed up with every class: strict order of 7 and 6, shares of
       0 to 5 within 20% of the weights
   * - ``fi_egress_stress``
     - All four ports backed up with long packets, released together
   * - ``fi_egress_reset``
     - A reset in mid-traffic, then traffic of a new session
   * - ``fi_egress_bad_cells``
     - The loss test with the lost cells sent with a failed check and damaged
       data, and an idle cycle inside most cells; credit ends equal the
       checked unicast cells plus the declared losses
   * - ``fi_egress_mcast_pause``
     - All ports held while multicast arrives, once against the total
       threshold with 9,216-byte packets of every class, which pauses every
       class, and once against the threshold of whole packets with short
       packets of class 3, which pauses class 3 alone: the pause comes only
       past the threshold, and ends once the ports drain
   * - ``fi_egress_flush``
     - A flush of one source whose port is held, with complete packets
       queued, a long packet open in reassembly with its later cells waiting
       for order, short packets behind a missing cell and an open multicast
       segment, while other sources carry on. Cells of the source sent during
       the flush are dropped and counted as quiet drops, the source gets no
       credit end while closed, a second flush waits for the first, which
       ends within its bound, the complete packets are delivered once the
       port runs and nothing else of the source is, and a new session from
       sequence number 0 is delivered with one credit end per cell. The class
       events count delivered cells and discarded packets.
   * - ``fi_egress_traffic_wide``, ``fi_egress_loss_wide``,
       ``fi_egress_stress_wide``, ``fi_egress_flush_wide``
     - Traffic, loss, stress and flush at eight FIs and eight planes

Every egress test drives the plane links with one idle cycle inside about a
third of the cells, at random, as at the control slot.
