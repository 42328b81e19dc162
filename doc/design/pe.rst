Plane element design
====================

The plane element (PE) is an output-queued switch with one shared cell buffer.
Every link delivers good cells into a small elastic buffer, a header check
routes each unicast cell to an output link or opens and follows a multicast
segment, and the cell is written into the shared buffer at the input's own
phase. A multicast segment is held until it closes, and replication then puts
one entry for it on the multicast queue of every member in one cycle. Each
output link has one queue per class for unicast and one for multicast, a
scheduler that chooses the next queue, and a two-cell prefetch buffer that
feeds the link's transmitter.
The PE never changes a cell and never recomputes its CRC.
Addressed control entries take a separate path through the control entry
switch.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``ats_pe_core``
     - Reset synchronizer, frame timer, ingress, buffer and output scheduler.
       Tests use it alone, with ``cfg`` and the table port driven directly.
   * - ``ats_pe_top``
     - Chip ports, the CSR block and the core. It gates the links' enables
       until both are initialized and raises the CRC limit error from the
       links' ``crc_limit`` events.
   * - ``ats_pe_ingress``
     - One ``ats_link``, one ``ats_pe_input`` and one copy of the frame
       timer per link, the route table, the control entry switch and the
       reachability vector. The copies count in step with the core's timer,
       and each drives only its own link and input, so no frame signal fans
       out to every link.
   * - ``ats_pe_input``
     - Header check, multicast segment admission, close markers, the unicast
       threshold refusal, drop events and the two-cell elastic buffer of one
       link
   * - ``ats_pe_mcast_allow``
     - Multicast allowance of every link and the pool under ``MCAST_CAP``
   * - ``ats_pe_route_table``
     - Route entries in flops and the table port
   * - ``ats_pe_group_table``
     - Group member masks in a RAM, its clearing sweep, table commands and
       member lookups
   * - ``ats_pe_entry_switch``
     - Input entry queues, one arbiter and one entry queue per output
   * - ``ats_pe_buffer``
     - Read lanes, the group start multiplexers, the walk of unused
       segments, thresholds and freed rows, around:
   * - ``ats_pe_buffer_write``
     - Write lanes, beat steering, the write pipeline that links or
       releases each cell, and the open multicast segment of every input
   * - ``ats_pe_buffer_alloc``
     - Free rings, free and open counts, and the write group choice, in the
       start cycle or ahead
   * - ``ats_pe_buffer_group``
     - Eight slice RAMs of one group, its access pipeline, reference counts
       and next pointers
   * - ``ats_pe_buffer_queues``
     - Head, tail and count of every queue
   * - ``ats_pe_buffer_read_arb``
     - Choice of one read per read lane, with group conflicts between lanes
       and claims
   * - ``ats_pe_buffer_output``
     - Pick intake, multicast segment cursor, read request, two-cell prefetch
       and unload of one output
   * - ``ats_pe_buffer_replicate``
     - Segment store per lane, group lookup at the first cell, member
       mapping, threshold refusals, one segment enqueued on every member per
       cycle, and the walk that frees a segment with no member or one that
       never completed
   * - ``ats_pe_buffer_mcast_queues``
     - Segment entries per output and class (eight each) and their cell counts
   * - ``ats_pe_class_stat``
     - Refusal and full-drop events per output and class for the CSR block
   * - ``ats_pe_out_sched``
     - Class choice and pacing of every output

Ingress
-------

A link hands over every cell as eight beats as they arrive, with at most one
gap cycle where the sender's control slot fell, and gives the CRC verdict
(``rx_cell_good``) with the last beat. The header check looks at beat 0 in the
cycle it arrives. A unicast cell is kept when
bits 11:6 of its destination are zero, the route entry of its destination FI
is valid and names a link below ``NUM_LINKS``, and that link is UP. A cell that
fails the check raises ``header_drop``. A cell whose output is not UP is
dropped at beat 0, and raises ``down_drop`` with its last beat when
``rx_cell_good`` is 1 (``arrive_down_q`` holds the decision). The class field
has no invalid value, so no cell is dropped for its class.

A multicast first cell opens a segment when the link's allowance covers its
``seg_len`` and its lane's segment queue has room (``buffer_input_mcast_room``).
The input then keeps the segment's group and class, counts its cells, and
marks the cell that closes it (``seg_end`` or the ``seg_len``-th cell) with
``seg_last``. Every multicast cell carries ``mcast``, its input link in
``out_link``, its group and class to the buffer. When a segment must close
without a cell (the link left its session, a new first cell cut it, or its
last cell found the elastic buffer full) the input sends a close marker: a
start with ``close_only`` set, no row and no beats, carrying the segment's
group and class as they stood at the close. Every arrival and whether it was
kept go to the allowance unit.

A unicast cell is refused at its start when its output and class is at its
dynamic threshold (``buffer_input_uc_over``, registered in the buffer). The
slot is freed as if it had started, and ``input_uc_refused`` carries the
cell's output and class to ``ats_pe_class_stat``.

A kept cell goes into the elastic buffer of its input, a ``ats_ram_1r1w`` of
sixteen beats holding two cells. The input starts the cell's write into the
shared buffer in the next data slot of its phase (link number mod 8) after
beat 0 is stored, and reads beat ``b`` from the elastic buffer so that it
reaches the buffer one cycle after the start plus ``b``. The start comes at
least two cycles after beat 0, so beat ``b`` is always stored before it is
read, also after a gap. The verdict is stored with the cell's slot at its last
beat and handed to the buffer beside beat 7 (``input_buffer_good``).

The slots form a ring with a write and a read pointer. A slot is taken at
beat 0 and given back when the cell's read starts, which can be before the
cell's last beat has arrived. The write pointer therefore moves only at a
kept cell's last beat, and nothing else is written into the ring.

Two slots are enough for the following reason. The peer sends a cell only in
its own phase slot, so cells arrive four to a 33-cycle frame, eight, eight,
eight and nine cycles apart, and the input's phase slots follow the same
pattern at another offset. Each cell therefore starts in a phase slot at most
ten cycles after its beat 0 arrives, and its slot is free again one cycle
after the start, at most eleven cycles after beat 0. The cell after the next
one arrives at least sixteen cycles after beat 0 and finds that slot free.
This holds only while every phase slot that a stored cell can take goes to
that cell, which is why close markers take none of them. A link that comes
back UP at another offset, or after a reset of its FI, keeps the same
pattern, and a cell cut by a link failure is filled up by the link to eight
beats, so the ring stays in step. A cell that finds both slots in use is
dropped with ``elastic_drop``, and a bound assertion says this never happens
with a peer that keeps its phase. The unit test ``pe_input`` measures a
longest wait of ten cycles from beat 0 to the start, with at most two cells
stored.

A close marker is held in its own register (``close_pending_q``) and not in an
elastic slot. It starts in a phase slot of the input in which no stored cell
starts, so it never delays a cell. A cell whose beat 0 arrives in that cycle
could not start there anyway. While the marker waits, a first cell on the link
is dropped as a cut (``header_drop``), because the buffer closes one segment
of an input before it opens the next.

The marker comes quickly in every case the FI can produce. An FI sends no
cell while its link is not UP, so its cells stop before its HELLO shows the
session's end, and the marker follows the cells stored. A cut first cell
frees its own phase slot once the link's cells no longer lag the phase
slots, which their spacings bring about once per frame. The unit test
``pe_input`` checks that a marker starts within one frame and one phase slot
(42 cycles) of its close. At its listed seed it measures 17 cycles after a
session end and 9 after a cut, and over seeds 1 to 60, run by hand, the
longest were 19 and 34 cycles. A peer that sent cells in every phase slot
after its session ended would hold the marker back until it paused, and the
first cell of its next segment would be dropped as a cut.

The link passes every cell through as it arrives and gives its CRC verdict
(``rx_cell_good``) with the last beat, and the ingress hands it on unchanged.

The route table holds one entry per link in flops, reset to FI ``d`` on link
``d``, and answers every input's lookup in the same cycle. Table requests are
always accepted and answered one cycle later with the entry as it stands after
the request. Another table, or an index at or above ``NUM_LINKS``, reads as
zero and ignores writes.

The group table is a ``ats_ram_1rw`` of 4,096 x 64 bits with one access per
cycle. After reset a sweep writes zero to every entry, and ``init_done`` of the
core follows the end of the sweep. Member lookups take the RAM first. A table
request that has waited seven cycles takes the next cycle, because lookups
could otherwise hold it past the time limit of indirect access. Reads and
writes are answered one cycle after they are taken, a write with the data
written. The replication engine drives the lookup port.

Control entry switch
--------------------

Every link's receiver gives at most one addressed entry per cycle. The switch
looks up the entry's destination FI in the route table and checks the route
in the cycle the entry arrives. The route of every FI is checked once (valid,
below ``NUM_LINKS``, output UP) beside the lookups, so each input only
selects the result. The entry is registered with its output link, the
result of the check and its output decoded one-hot, and in the next cycle it
is queued in a four-entry queue of its input. An entry without a valid
route, or whose output is not UP, is dropped with ``entry_route_drop``, and
one that finds the input queue full with ``entry_overflow_drop``. Both drop
flags are registered.

The head of each input queue sits in its own register with its output link
decoded one-hot, so the arbiters start from flops, and three entries wait
behind it in the switch. The one-hot flags are zero while the queue is empty,
so they are the requests. The input is written into the next free slot behind
the head in every cycle that the queue has room, even when it moves straight
to the head in that cycle, so the slot write waits neither for the route
check nor for the grants. Only the slot pointer depends on them.

An entry that finds its input queue empty requests its output from the input
register, beside the head's flags, so the head adds no cycle. Its one-hot
request is registered with the entry only when the queue will be empty in
the next cycle, which keeps the arbiters starting from flops. An entry taken
there counts in and out of the queue at once and never reaches the head. One
that is not taken moves to the head as usual. With the one-cycle arbiters the
queue also counts as empty when its last entry is taken in the cycle the new
entry arrives. With the arbiter trees it does not, because the pop's load on
that term missed the clock at 64 links, and such an entry goes through the
head.

Each output has an arbiter over the inputs whose queue head names it. Up to
16 links it is a one-cycle round-robin arbiter (``ats_arb_rr``). Beyond 16 it
is the registered two-level arbiter ``ats_arb_rr_tree``, and its winner is
taken only while that input still requests the output, because the winner was
chosen a cycle earlier. The tree makes this check in the winner's group
(``CHECK_HELD``). The winner moves into the output's eight-entry queue,
or is dropped with ``entry_drop`` when that queue is full. The queue offers its
head to the link's ``tx_entry`` port only while the link is UP, and is flushed
without a count while the link is not UP.

Every link advertises the same reachability vector in ``tx_local``: bit ``d``
is set while the route of FI ``d`` is valid and its link is UP. The vector is
registered. ``tx_local.allow_total`` is the link's own granted count and
``tx_local.paused`` is zero, because a PE never pauses an FI.

Multicast allowance
-------------------

``ats_pe_mcast_allow`` keeps, per link, the granted and received counts (14
bits, cumulative), a settle slot (a sent count, valid bit and timer), and an
orphan count, and one pool count of multicast cells held plus allowance
outstanding. A link's outstanding allowance is granted less received. The cap
is ``MCAST_CAP`` raised to at least ``PE_MCAST_WINDOW`` (127 cells, the full
range of ``seg_len``), registered.

A link is in session while it is UP and ``rx_local.peer_up`` is set, which
the link takes from the last HELLO. While out of session, the link's granted
and received counts are held at zero, and what it held moves into its orphan
count, which the pool gives up at the link's next visit. Keeping the return
on the visit path means the pool takes one link's return per cycle, not a sum
over every link. The unit needs at least two links, so that a link's visit
and decision never fall in one cycle.

One link is visited per cycle, in two stages. The first registers what the
link asks for: the wanted count from ``rx_local.mcast_wanted`` less the
granted count when it is ahead, up to 127 cells. The second grants it when
the pool plus the grant stays within the cap and within the free rows, or
makes the link the waiting link, and no other link is granted until the
waiting link has been. The visit order bounds the wait: each other link is
visited at most twice between a link starting to ask and its grant, and
grants to the others can only come in the visits before the link's own.

The same visit settles the FI's sent count. A link whose
``rx_local.mcast_sent`` is ahead of its received count loads it into its
settle slot with a timer of ``PE_ALLOW_SETTLE`` (66 cycles). When the timer
has run out and the link has no charge in the visit cycle or the next one,
the first stage registers the amount, the slot's value less the received
count and no more than the allowance outstanding. Every link's amount is
computed beside the others, and the visit only selects one. The second stage adds
it to the received count and takes it from the pool. The orphan count is
read at the first stage and taken at the second in the same way. Both stages
keep the pool update to one registered amount of each kind. The pool less
its losses is summed ahead of the decision, so the decision's path is the
room check and a choice between that sum with and without the grant. A value that arrives
while the slot is busy waits for the slot, which delays a settle by at most
one more timer.

The input charges its link's allowance with ``input_mcast_charge``: the
``seg_len`` of a first cell, and nothing for a later cell or a cell with no
segment, whose loss the settle takes care of. The unit adds the smaller of
the charge and what the link holds to the received count. A charge marked with
``input_mcast_reserve`` (an admitted segment) stays in the pool, and the
segment's cells move from reserved to held as they are stored. Any other
charge leaves the pool. When a segment closes, by its last cell or because
its link left its session or a new first cell cut it, the input returns the cells it
reserved and did not keep with ``input_mcast_release``, counted with
``mc_kept_q``. The unit registers each link's charge and return on entry,
because they come late in the cycle from the header check, and a link's next
first cell comes at least eight cycles later, so it always sees its own
charge. What each link's charge and return take from the pool is
registered per link, then summed into one register, and lowers the pool two
cycles after it reaches the unit, because the subtraction, the smaller-of
and the 64-way sum did not fit one cycle at 64 links. The rows given back by
the buffer (``buffer_allow_freed``: last reads, walks, bad cells and cells
with no row) lower it a cycle after they arrive. Grants raise it at once, so
the pool never reads below what is committed.

Shared buffer
-------------

The buffer holds ``PE_CELLS`` cells in ``PE_CELLS / 64`` groups of 64 rows.
A group is eight slice RAMs (``ats_ram_1rw #(256, 64)``), one per beat. An
access that starts in group ``g`` runs down a pipeline of eight stages, and
stage ``b`` drives slice ``b`` one cycle later than stage ``b - 1``. Two
accesses that start in one group on different cycles never meet in a slice,
so a group takes one new access every cycle.

Writes
~~~~~~

In a data slot of phase ``p`` the inputs ``p``, ``p + 8``, ``p + 16`` and so
on may start a write. Input ``p + 8j`` uses write lane ``j``, so there are
``ceil(NUM_LINKS / 8)`` lanes and at most that many writes start per cycle.
Each lane carries eight beat buses, one per slice, and the beat bus of slice
``b`` is taken from the input whose phase started ``b + 1`` cycles earlier.
The slice write data is then a multiplexer over lanes only.

Up to 16 links (one or two lanes) a write is given its group in its start
cycle. The allocator keeps ``3 x lanes`` candidate groups, registered: the
first groups with a free row found from a pointer that steps by one group
every cycle, so writes spread over all groups. The search reads registers only
and counts the free groups with a log-depth prefix count, so it is off the
write start path. In the start cycle a candidate is skipped when a read starts
in it (its group is compared with the group of each read lane) or when it lost
its last row to a write in the cycle of the search, and the requesting lanes
take the rest in lane order. Reads, emptied candidates and earlier lanes
exclude at most ``3 x lanes - 1`` candidates, so a write finds a group
whenever more than that many groups had a free row. Otherwise a lane that
finds none drops its cell with ``full_drop``, and the checker asserts that
every group with a free row was then taken.

At 32 and 64 links that choice misses the clock, so the write groups are
chosen ahead (``WRITE_AHEAD``). Every cycle the search finds ``lanes``
groups, the first from a pointer that steps by ``lanes`` groups, and they
become the write groups of the cycle ``S + 1`` later, where ``S`` is the
number of read stages (2 at 32 links, 4 at 64). In between they are held in a
register pipeline, and every read stage keeps off the groups held for the
read cycle it chooses for, so writes come first and a write never meets a
read. In the write cycle the ``k``-th requesting lane takes the ``k``-th held
group. The valid groups come first, so lanes take them in lane order. The
pointer step makes each group a write group in one cycle of every
``groups / lanes`` (8 at both sizes).

The held groups of the write cycle are decoded into one-hot masks a cycle
ahead, and the row each one will take is read from its ring then, together
with the row after it. A group that is also written in the cycle before takes
that second row, which is in the ring already because the group had two open
rows when it was chosen twice. The write cycle itself only ranks the
requesting lanes, so the group starts, the ring heads and the free counts
follow the requests through a few gates, and no group number is compared in
it.

A held group promises one of its rows. The allocator keeps an open count
per group, the free rows that no held group promises, and lowers it a cycle
after the search that chose the group. The search takes two cycles. In the
first, each group's open count, less the choice of the last search (decoded
from the candidate registers), is compared with one and with two, and both
flags are registered in the order of the next pointer. In the second, the
search offers a group with two such rows, or with one if the search in
between did not take it. That search's choices are kept in its own order,
which is one pointer step from the next. No search path starts at a count or
the pointer. A held group that no lane takes gives its row back a cycle after
its write cycle. A choice can therefore never be spoiled: a group takes at
most one write per cycle, and each of them was counted when it was chosen. A
lane that finds no valid held group drops its cell with ``full_drop``. This
happens only when the lower requesting lanes took every group that had an
open row ``S + 3`` cycles before, so near a full buffer a cell can be dropped
while rows promised to other cycles, or freed in the last ``S + 3`` cycles,
are free. The checker of
the allocator asserts that the free rows of every group are its open rows
plus those held, that the search leaves a group out only when fewer groups
were open, and that the groups of one cycle differ.

A write runs down an eight-stage pipeline beside its group's access pipeline.
When beat 7 is written the verdict of the cell is there: a good cell is linked
into its queue, and a bad cell's row is released into its group's free ring.
Releases, the walk's included, are registered once before they reach the
groups and the rings, so a row comes back a cycle after its verdict. A ring
takes a read's free and a release in one cycle.

Reads
~~~~~

Output ``p + 8j`` reads through read lane ``j``. Each read lane starts at most
one read per cycle, and slice ``b`` of the lane's read bus is taken from the
group its read started ``b + 1`` cycles earlier. The read network is
therefore ``lanes x 8 x groups`` 256-bit multiplexer inputs, the same as the
write side, and each output's prefetch takes only its own lane's bus.

The lanes choose in stages of two lanes, one stage per cycle, so the reads
that start in one cycle are chosen over ``lanes / 2`` cycles (one cycle up to
16 links, two at 32 and four at 64). Stage ``s`` holds lanes ``2s`` and
``2s + 1``, and every lane chooses in every cycle, each stage for a different
read cycle. Up to 16 links reads come before writes. At 32 and 64 links a
stage also keeps off the groups held for the writes of its read cycle.

A lane takes one of its requesting outputs whose group no lane of an earlier
stage, and no lane ahead of it in its own stage, took for the same read cycle:
a claimed output first, then an output with both prefetch cells empty, then
the first from a pointer. The pointer names the output whose link takes a
cell in the next data slot (three data slots ahead of its phase slot), so the
outputs of a lane come in the order their cells are due, and the output whose
turn has just passed comes last. A lane with fewer than eight outputs points
at its first output in the phases it lacks. The order of the two lanes of a
stage swaps every cycle.

An earlier stage would win every conflict with a later one, so a lane of the
last stage could lose one group for many cycles in a row. Each output
therefore counts the cycles its request found its group taken (by an earlier
lane, a held write or a claim), and after three such cycles it claims its
group. Each lane registers one claim, for its lowest output that has waited
that long. A claim holds the group back from the lanes of all earlier stages,
for every read cycle they choose, until the claimed output is chosen, so the
winner of a conflict moves to the lane that has waited. The claim is
registered a cycle after the count, and from ``S`` cycles after that no
earlier stage has taken the group for a read cycle of the claimed lane. The
claimed output can then lose its group only to a held write, to the other
lane of its stage or to the claim of a later stage. Two claims on one group
are served latest stage first.

Each stage compares the groups of its outputs with the group that each lane of
the earlier stages took, with the held write groups and with the claims of
later stages, and with each other's groups. All of these arrive as registers,
one group and a valid bit per lane, so a stage at 64 links makes at most 21
compares per output and never looks a group up in a set of all groups. Each
output gives its request's group in two registered copies, one for the
compares with other lanes, writes and claims, and one for the compares within
the stage and the selection of the cell a lane takes. The cell each lane
takes is found beside its choice, from the cell of every candidate choice. Both
lane orders are chosen in parallel and the order of the cycle is kept, so a
stage is two lane choices deep. Each stage boundary also carries the row
that each earlier lane took, and the complete choice is registered as a
group, a row and a valid bit per lane, the earlier lanes' from the boundary
and the last stage's lanes' from their outputs. The read starts one cycle
later. The group starts are decoded from these registers, and up to 16
links the write allocator compares its candidates with them, so no choice
fans out to every group in the cycle it is made.

An output is told of its choice a cycle after it (``arb_output_chosen``),
and it offers its next request the cycle after that, while the read of the
first is still on its way through the later stages. The request that it
still offers in the cycle of the notice is held out of every stage. With
one stage the notice and the grant fall in the same cycle. A lane idles only while each of
its requesting outputs wants a group that another lane took for the same read
cycle, that is held for a write of that cycle, or that a later stage claimed,
and the checker asserts this against the requests the lane saw. It also
asserts that a read never starts in a group held for a write.

At full load a lane needs 32 reads of its 33 cycles per frame. Under
permutation traffic each output wants one group at a time, and a lane that
loses one output's group to another lane serves another of its outputs. An
output that has lost a turn then keeps a request before its lane in every
cycle but the one after each choice, and the lane's pointer serves it
before the outputs whose cells are due later, so it can catch up.

Multicast segments
~~~~~~~~~~~~~~~~~~

A multicast write runs down the same pipeline as a unicast one. At its commit
the buffer appends a good cell to its input's open segment, a chain of head,
tail and count registers per input, by writing the old tail's next pointer
through the lane's next pointer port, which that lane's unicast link would
otherwise use. A close marker and a multicast cell that found no row travel
down the pipeline too, with no group start. The commit that carries
``seg_first`` opens the segment, and the commit that carries ``seg_last``
closes it and hands head, cell count and class to replication, marked whole
unless a close marker closed it. The write pipeline
carries a bit beside each start that tells a close marker from a cell that
found no row, because both travel as ``close_only``.

Replication
~~~~~~~~~~~

``ats_pe_buffer_replicate`` keeps a store of segments for each write lane,
sized from the multicast cap. A segment holds at least one cell of the cap
from its admission until its rows are freed, the cap is at most ``PE_CELLS`` /
2, and so a lane never holds more than ``PE_CELLS`` / 2 segments. The store
has ``PE_CELLS`` / 2 places per lane, plus two for each input of the lane (16
at eight links or more). The extra places cover the allowance that a segment's
last cell gives back at the input about ten cycles before its close reaches
the store. An input still asks for room (``buffer_ingress_mcast_room``), and
the checker asserts that the room is never short, so the allowance alone
decides admission.

The store of a lane is a ring of tags in the order first cells commit. An
opening commit takes the next tag, records it as its input's open tag and
pushes the group onto the lane's lookup queue. The lookup queues are served in
round robin, one lookup per cycle. The answer is registered, mapped to links
through the route table, masked with the links that are UP and written into
the lane's member RAM at the next tag to answer, because the answers of a lane
come in tag order. A close writes head, cell count, class, the whole flag and
the tag's lap bit into the lane's segment RAM at its tag. The tag is its
input's open tag, or the one taken in the same commit by a segment of one
cell.

The lap bit flips each time the ring wraps, so an entry written in the ring's
present pass can be told from one left by the pass before without a flag per
tag. After reset a sweep writes every entry with the lap bit of the pass
before, one entry of each bank per cycle, so it takes half as many cycles as a
lane has places, and the lanes report no room until it ends. The PE top keeps
its links down for longer than that while the group table is cleared.

The segment and member RAMs are each split into an even and an odd bank. Each
bank reads, in every cycle, the first tag of its parity from the oldest tag
on, from address registers of its own. The oldest tag of the next cycle is
therefore always being read, whether or not one leaves in this cycle, and no
read address depends on this cycle's choice. A lane offers its oldest tag once
the entry read there carries the present lap and the tag's lookup has been
answered. An answer counts two cycles after its member RAM write, so the read
of a chosen tag always returns its members. The banks keep reading the chosen
tag in the next cycle, because their addresses move only at the end of the
choice, and the read stage takes the entry from them then, by the registered
lane and parity. The lanes take turns, and one tag leaves per cycle. Because
the tags are given back in the order they were taken, a segment also waits for
the older segments of its lane to close. The counts of a lane (admitted, in
the ring, answered) are differences of running totals, so that a pop only
enables one incrementer. Replication is a pipeline of four stages, so that the
enqueue on every member does not reach back to the queue state:

.. list-table:: Replication pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - Pop
     - Round robin among the lanes whose oldest tag is ready
   * - Read
     - The entry and members of the chosen tag from the banks, with the
       members masked with the links that are UP, registered. A segment that
       is not whole or has no cell gets no member.
   * - Compare
     - A member is refused when its queue of the class is at its multicast
       threshold, or holds eight entries counting the entry of the stage
       below. The members left, their count and the refusals are registered.
   * - Enqueue
     - One entry ``{head, cells, copies}`` is pushed onto the queue of the
       class of every member left, and the refusals go to the class
       statistics

A segment with no member left goes to a walk queue of four entries. The walk
reads each row's next pointer through a read port of its own on the next
pointer flops, and frees the row through its group's release port in a cycle
with no bad cell released there, one row per cycle. The pop stage takes a
segment only while the walk queue has room for every segment in the pipeline,
so the walk can slow replication but never loses a segment. A segment with no
cell stored leaves the pipeline with nothing to do.

Each output has one segment cursor. A multicast pick takes the cursor's next
cell, or the first cell of its class's head entry when no segment is open. The
read's dequeue moves the cursor to the next pointer read with it, and the last
cell pops the entry. ``buffer_sched_mc_seg_end`` tells the scheduler whether
the next multicast cell of a class closes its segment.

A read carries the copies of its entry (1 for unicast) to its group's slice 0.
A row counts the reads it has had, because a multicast row is written before
its copies are known, and the read of the last copy frees it: its count equals
the copies less one, registered at the start. The freed row reaches the free
ring a cycle later, because the count read and the ring write do not fit in
one cycle together.

Queues
~~~~~~

Every output has sixteen queues, unicast and multicast for each class, kept
as linked lists. A queue has head, tail and count registers, and every row has
a next pointer held beside its group. The count is held as two registers, the
count of the cycle before and the change made in that cycle (the cells linked
less the one dequeued), and the count is their sum. The lanes then reach a
small sum only, and the carry through the whole count runs between registers.
Whether a queue is empty or holds one cell is told from the change and the
first three values of the older count, without the sum. Cells linked in one cycle are linked in
lane order, so a lane whose queue also takes an earlier lane's cell in the same
cycle links behind that cell. One flow always uses one lane and every write
takes the same eight cycles, so every flow stays in order. The next pointer
write is registered once before it reaches the groups, so it lands a cycle
after the link. The group of each write is decoded ahead of that register,
so every group reads a flag of its own per lane, in two copies: one for the
row writes and one for the forwards. A group forwards a write in its landing
cycle to a read or a walk of the same row, so no read sees the old pointer.

Each row also has a count of the reads it has had (see Multicast segments).
A write and a release clear it. The row returns to its group's free ring two
cycles after the read of its last copy started, and a later write can only use
it in a later slice cycle than the read.

Prefetch and unload
~~~~~~~~~~~~~~~~~~~

The scheduler gives an output a pick (class and kind) while no earlier pick
waits in the output's pick register and no multicast cell is held. A
multicast pick moves the segment cursor only at its dequeue, so the output
takes no pick from a multicast pick until that cell's dequeue. A multicast
pick is also taken only while the output holds no unicast cell requested,
in flight or being dequeued, as if every pick waited for the one before.
Taken earlier, multicast picks let the outputs of a PE at its multicast cap
refuse fewer copies, the buffer then held more of them, and unicast queues
reached their dynamic thresholds. The pick register holds the queue index
alone, so the scheduler's pick never reaches a pointer multiplexer.

From the pick register the pick moves to the request slot once the slot is
free or its request is chosen in that cycle. A unicast queue has at most one
cell requested, in flight or being dequeued. A pick of a queue with a cell
requested or in flight waits for that cell's dequeue, and a pick of a queue
being dequeued takes the next pointer that the dequeue reads in that cycle,
because the queue's head moves only at the end of the cycle. Any other
unicast pick takes its queue's head cell, and a multicast pick takes the open
segment's next cell or the first cell of its class's head entry.

Each output counts, per class, the unicast picks it has taken and not yet
dequeued, and shows a unicast queue ready to the scheduler only while the
queue holds more cells than that count, so a cell is never picked twice. The
compare is registered, so the queue's count never reaches the scheduler's
round robin, and it is computed as it will stand in the next cycle, so the
ready is never a cycle old. A dequeue takes one cell off the queue and one
pick off the count in the same cycle, so it leaves the compare unchanged. A
pick taken in the cycle needs a second free cell, so the register then
compares the queue with the count plus one. A cell linked in the cycle comes
from a flag of the queue unit, registered there on its own
(``queue_uc_linked``), which is ORed after the register. The ready therefore
equals the compare of the queue's present count with the picks held in every
cycle, and an assertion holds this.

The output requests a read while the cells in use and the reads chosen and
not yet granted leave one of its two prefetch cells free. Cells fill and
leave in turn, so that cell is the one the read will fill. The reads chosen
and not yet granted wait in a record of two entries, which gives the dequeue
its queue and group and the read its copies at the grant. A cell is free
from the cycle after it starts to leave, so the link's ready never reaches
the read choice. Slice ``b`` of the read lands in the prefetch
cell two cycles after the read start plus ``b``, which is never before beat
``b`` of the cell it replaces has left. A cell starts leaving once its beat 0
has landed and the link shows ``tx_cell_ready``, and leaves as eight beats on
consecutive cycles, unchanged. While the link is not UP the cell is discarded
at the same pace and ``cell_discarded`` is raised, so a down output drains its
queues.

.. list-table:: One cell through the buffer, earliest cycles
   :header-rows: 1

   * - Cycle
     - Write side
     - Read side
   * - ``t``
     - Input starts in its phase slot, row taken from the free ring
     -
   * - ``t + 1`` to ``t + 8``
     - Slice ``b`` written in ``t + 1 + b``, verdict with beat 7, cell linked
       or released in ``t + 8``
     -
   * - ``t + 9``
     -
     - Queue shown ready to the scheduler, pick of the cell
   * - ``t + 10``
     -
     - Cell of the pick found, from the queue's head
   * - ``t + 11``
     -
     - Read chosen by its lane
   * - ``t + 12``
     -
     - Read starts, next pointer and reference count read, head moved
   * - ``t + 14``
     -
     - Beat 0 in the prefetch and on its way to the link

The table holds up to 16 links. At 32 and 64 links the read choice takes
``lanes / 2`` cycles, so the read side runs one and three cycles later.

Each output's scheduler may save one unused pick, so after an idle time the
output fills both prefetch cells and runs one cell ahead of its link. A read
then has a whole cell time, less the read latency, to win its lane.

RAMs and their operations
~~~~~~~~~~~~~~~~~~~~~~~~~

At 64 links there are 8 lanes and 64 groups. Every link moves four cells per
33 cycles, so 7.76 cells are written and 7.76 read per cycle on average, at
most 8 writes start per cycle, and each group starts at most one access per
cycle.

.. list-table::
   :header-rows: 1

   * - Storage
     - Kind and size
     - Instances
     - Operations per cycle, worst case
   * - Slice RAM
     - ``ats_ram_1rw``, 64 x 256
     - 8 per group
     - One read or one write, from the access at that stage
   * - Elastic buffer
     - ``ats_ram_1r1w``, 16 x 256 (flops)
     - 1 per input
     - One write (arrival) and one read (departure), never the same beat
   * - Prefetch
     - Flops, 2 x 8 x 256
     - 1 per output
     - One beat loaded per slice, one beat unloaded
   * - Free ring
     - Flops, 64 x 6 with head, tail and count
     - 1 per group
     - One pop (write start), one push from a read and one from a release
   * - Next pointers
     - Flops, 64 x ``log2(PE_CELLS)``
     - 1 per group
     - One write per lane into any group (8 at 64 links, never the same row),
       one read (the read start of that group)
   * - Read counts
     - Flops, 64 x 7
     - 1 per group
     - One read-modify-write, by the access that starts in the group, and one
       clear by a release
   * - Multicast segments of the inputs
     - Flops, head, tail and count
     - 1 per input
     - One commit, by the input's lane
   * - Lane close queues
     - ``ats_fifo_flop``, 24 x 40
     - 1 per lane
     - One push (a close), one pop (replication)
   * - Lane lookup queues
     - ``ats_fifo_flop``, 24 x 17
     - 1 per lane
     - One push (an open), one pop (a lookup)
   * - Segment slots
     - Flops, 24 member masks of ``NUM_LINKS`` bits
     - 1 per lane
     - One slot taken, one answer written and one slot given back
   * - Multicast queues
     - Flops, 8 entries of head, cells and copies, and a cell count
     - 8 per output
     - One entry from replication, one cell taken and one entry popped by the
       output
   * - Queue registers
     - Flops, head, tail and count
     - 16 per output
     - Up to one enqueue per lane into one queue, one dequeue per output
   * - Route table
     - Flops, 7 bits per link
     - 1
     - One table write, and one cell and one entry lookup per input

The next pointers are the only storage written from anywhere: an enqueue
writes the pointer of its queue's tail, which can sit in any group. They are
flops with one write port per lane. At 64 links that is 4,096 entries of 12
bits with eight write ports, which costs more area than a RAM would but has
no conflict to resolve.

Output scheduler
----------------

Each output may take one pick per eight data slots, counted from its phase
slot, which matches the rate of its link. Classes 7 and 6 go first in that
order. Classes 0 to 5 share by weighted round robin counted in cells
(``ats_arb_wrr`` with ``cfg.out_weight``, where a weight of zero counts as
one), and a weight change takes effect at the next turn of a class.

Within a class, unicast and multicast take turns when both are eligible.
``buffer_sched_mc_seg_end`` comes from the buffer's segment cursor.
Unicast is never paused. A multicast queue is eligible while it holds cells
and its class is not paused by the output link's ``rx_local.paused``, and
while a multicast segment is open only that segment's class may send
multicast, whatever the pause says. A segment is open from its first
multicast pick until a pick whose head cell closes it
(``buffer_sched_mc_seg_end``).

Timing
------

These are the longer paths and how they are kept short:

* The write start: up to 16 links the lane multiplexer, the candidates and
  the read lanes' groups (both registered in the cycle before), the
  registered flag of each candidate's group that says it has a free row, the
  free ring head and the group start. The free count and that flag are
  summed with and without a pop, and the pop only selects. At 32 and
  64 links the lane's held group, registered, through the free ring head to
  the group start, and the held group's decode to the free count. The
  candidate search, a rotation and a log-depth prefix count over the free or
  open counts, runs from registers to registers beside it, and the open
  counts take the last search's choice a cycle later. Over 64 groups that
  search still misses the clock (timing chapter, Results).
* The claims of the read choice: the wait counts, one compare per output and
  a priority choice per lane, registered, so a claim adds one compare per
  later lane to a stage.
* The link of a finished write: the verdict and the lane's queue and tail,
  eight cycles after the start, into the register of the next pointer write.
  That register drives every group, which decodes its group and row from it
  and compares it with its read and walk rows for the forward.
* The read choice: two lanes per stage, each an eight-way rotating choice,
  with the group of every earlier lane and the choice of the last stage
  registered per lane.
* The beat crossbars: on the write side a beat is steered first by phase (8
  inputs) and then by lane (``NUM_LINKS / 8``), and on the read side each
  lane's slice chooses among the groups.
* The entry switch arbiters are one cycle up to 16 links and registered
  two-level trees beyond.
* The group lookup answer: the member mask from the RAM, its mapping to links
  through the route table and the link state, registered into a slot.
* The replication stage: the registered members, the link state, the
  threshold flags and queue room, and the count of copies, registered. The
  threshold flags, the free row total and the queue counts they compare are
  registered beside it.
* The walk of a segment with no member: the next pointer of any row, read
  from the group's flops, and the release port of its group.
* The start of a write carries ``close_only`` and a dropped multicast cell into
  the write pipeline, which adds one gate after the group choice.

The synthesis results are in the timing chapter of the design notes.

Output and class statistics
---------------------------

Refusals and unicast full drops can reach one output faster than one per
cycle. Up to one unicast refusal per lane and a refused multicast segment of
up to 127 cells can arrive in a cycle. ``ats_pe_class_stat`` therefore keeps
a pending count per output, class and kind, and each cycle one class of each
kind hands over up to 15 of its count to the CSR block. The events are
registered on entry, which keeps the lane choice off the count adders at 64
links. The classes take
turns in round-robin order, and a class holding more than 15 goes ahead of
those that hold less. An input delivers at most one cell in eight cycles, so
the arrivals toward an output stay below ``NUM_LINKS / 8`` per cycle (8 at 64
links), and a large count falls by at least 7 in each cycle. The pending
counts are 10 bits wide and saturate, but no traffic that the links can carry
fills them.

Core ports toward the CSR block
-------------------------------

Besides the chip's link ports, ``ats_pe_core`` has these ports, which
``ats_pe_top`` connects to the CSR block. The CSR block's per-link multicast
allowance drop and pause inputs, and the multicast room error, are still
driven by zero in the top.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``rst_n_sync``
     - out
     - logic
     - Reset after the synchronizer, for the CSR block
   * - ``cfg``
     - in
     - ``pe_cfg_t``
     - Configuration
   * - ``table_req_valid``, ``table_req``, ``table_req_ready``
     - in, in, out
     - ``table_req_t``
     - Route and group table access
   * - ``table_wdata_hi``
     - in
     - 32 bits
     - Upper word of a group table write (FIs 32 to 63)
   * - ``table_rsp_valid``, ``table_rsp``
     - out
     - ``table_rsp_t``
     - Response, one cycle after a request is taken
   * - ``table_rdata_hi``
     - out
     - 32 bits
     - Upper word of a group table response
   * - ``init_done``
     - out
     - logic
     - High once the group table sweep has ended
   * - ``link_state``
     - out
     - ``link_state_e`` per link
     - State of every link
   * - ``link_events``
     - out
     - ``link_events_t`` per link
     - The links' own event pulses
   * - ``input_events``
     - out
     - ``pe_input_events_t`` per link
     - One-cycle pulses of the input side, below
   * - ``output_events``
     - out
     - ``pe_output_events_t`` per link
     - One-cycle pulses of the output side, below
   * - ``link_stat``
     - out
     - ``pe_link_stat_t`` per link
     - ``mcast_no_allowance_drop`` (a segment dropped without allowance) and
       ``pause_received`` (the pause bits from the FI changed)
   * - ``class_stat``
     - out
     - ``pe_class_stat_t`` per link
     - One class of refusals and one of unicast full drops per output and
       cycle, each with its cell count, from ``ats_pe_class_stat``, and
       ``sent_valid`` with
       ``cell_sent`` and the class from the header of the cell's beat 0
   * - ``mcast_room_drop``
     - out
     - logic
     - A multicast segment found no room in its lane queue, or a multicast
       cell found no row

.. list-table:: Event pulses
   :header-rows: 1

   * - Field
     - Raised when
   * - ``cell_accepted``
     - A good cell passed the header check and went into the elastic buffer
   * - ``header_drop``
     - A cell failed the header check
   * - ``down_drop``
     - A cell with a good CRC was dropped because its output link was not UP
   * - ``elastic_drop``
     - A cell found both elastic slots in use
   * - ``full_drop``
     - A unicast cell found no free row (error); a multicast cell that finds
       none raises ``mcast_room_drop`` instead
   * - ``entry_route_drop``
     - An entry had no valid route or its output was not UP
   * - ``entry_overflow_drop``
     - An entry found its input queue full
   * - ``cell_sent``
     - A cell started toward an UP output link
   * - ``cell_discarded``
     - A cell was discarded because its output link was not UP
   * - ``entry_drop``
     - An entry found the output entry queue full

Latency
-------

The time that a cell or an entry spends in the PE adds to the credit loop of
the fabric, because every request and grant crosses a PE and every granted
cell does. The figures below are measured at the PCS ports at light load,
from beat 0 of a unicast cell arriving to beat 0 leaving, and from the
control beat that carries an addressed entry to the control beat that
carries it on. A cell also waits for its input's phase slot and for its
output's, so the test meets every alignment of the frames and the table
gives the shortest latency and the mean over them. Every addressed type
takes the same path and has the same latency.

.. list-table:: Latency at light load in cycles (``pe_top_latency_*``)
   :header-rows: 1

   * - Links
     - Cell, shortest
     - Cell, mean
     - Entry, shortest
   * - 4
     - 23
     - 31.68
     - 10
   * - 16
     - 23
     - 30.47
     - 10
   * - 64
     - 26
     - 33.54
     - 11

At 64 links the read choice takes three cycles more, and the arbiter trees
of the entry switch one more. The tests fail when a shortest latency
differs from the table.

Assertions
----------

The bound checkers hold these properties as concurrent assertions:

* Every row is free, being written or queued: the free counts, the writes in
  flight and the queue counts add up to ``PE_CELLS``, and a shadow of held
  rows agrees.
* A write takes a row that is not held and a group that has a free row, and a
  freed or released row was held.
* A unicast cell is dropped only when every group with a row free since the
  cycle before is taken by a read or a write.
* At most one access starts in a group per cycle, a read never starts in a
  group that a write starts in, and two read lanes never start in one group.
* A read lane idles only while every output of it that requests wants a group
  another lane took.
* Writes start only in the input's phase slot and name an existing output.
* A dequeue is from a queue with cells, and a pick names a queue with cells.
* Every unicast queue is modelled from the commits, cell by cell in the order
  they were linked. Each dequeue names the model's head cell, which is also the
  cell its read took the cycle before, no cell is dequeued twice, every queue
  count equals the model's, and a unicast pick is taken only while its queue
  holds a cell that no earlier pick holds.
* An output holds one pick that waits for its cell at a time, takes no pick
  while a multicast cell is held, takes a multicast pick only while it holds
  no other cell before its read, and moves a waiting pick to its free request
  slot unless a cell of its unicast queue is requested or in flight.
* A prefetch beat is loaded before it leaves and is not overwritten before it
  has left, a cell leaves as eight consecutive beats, and it starts only while
  the link is UP and has room.
* A cell from the link is eight beats with at most one gap cycle.
* A read start finds a reference and a write start finds none.
* The link delivers whole cells, and the elastic buffer never overflows.
* A close marker starts only in a phase slot that no cell starts in, and a
  segment closes only after the marker of the one before has been sent.
* An output takes at most one pick per eight data slots and saves at most one,
  strict classes come
  first, a paused multicast class starts no segment, and multicast segments do
  not interleave.
* Each input entry is granted by at most one output, an entry toward a link
  that stays UP is held until the link takes it, and only addressed entries
  reach a link.
* A multicast allowance grant keeps the pool within the cap in force and the
  free rows, the pool never wraps, and no link holds more than a window.
* A replication entry goes only onto a queue with room and counts between 1
  and ``NUM_LINKS`` copies, and every lookup answer has a segment waiting.
* A read finds fewer reads counted than its copies, and a write finds a row
  with none.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it does
   * - ``pe_buffer_4``, ``pe_buffer_16``
     - Random writes from every input with one cell in ten failing its CRC,
       random picks and link backpressure, and a reset in mid-traffic; one
       input per output at full rate with two permutations, one crossing the
       read lanes, and all inputs to one output, both with a link model that
       drains one beat per data slot and fails on an idle slot while a cell
       has waited 40 cycles; buffer full with no picks at three loads (exactly
       ``PE_CELLS`` cells taken, and at 4 links no drop before that); one
       output down. Every cell's data is compared with a model, bad cells must
       never leave, and every row must be free after each drain.
   * - ``pe_buffer_32``, ``pe_buffer_64``
     - The same scenarios at 32 and 64 links, with the write groups chosen
       ahead and the claims of the read choice in use. The drain waits 20,000
       cycles plus nine cycles for every cell held, so that the hot-output
       scenario at 64 links (about 3,700 cells toward one output) can
       drain at the link rate.
   * - ``pe_buffer_perm_4``, ``_16``, ``_32``, ``_64``
     - Three rounds of 9,000 cycles, each with a random permutation, random
       classes and the frames of the inputs offset at random. Every input
       sends a cell in every phase slot of its own frame, every output link
       takes a cell only on its ready cycle, and the idle rule is checked in
       every phase slot from the arrival of each cell's beat 0.
   * - ``pe_buffer_4``, ``pe_buffer_16`` (multicast)
     - Multicast segments from every input to groups of one, two and every
       output, to no output and to an FI beyond the links, mixed with
       unicast, with bad cells and outputs that drain at different rates, so
       every output is in turn the last to read a row; the same with segments
       closed early by close markers, which must reach no output; segments of
       six cells from one input whose group entry is rewritten 30 cycles after
       each first cell, whose copies must follow the entry as it was at the
       first cell; with no picks, copies refused at an alpha of 3 and unicast
       threshold flags checked against the model's counts. Every copy's cells
       are checked in order and in full against the model, refused cells are
       counted, and every row is free after each drain.
   * - ``pe_mcast``
     - Four inputs and the allowance unit with FI models that start a segment
       only against the allowance they have seen 40 cycles late: every link
       gets its share of a cap of two windows, every covered segment is kept
       whole and the pool never exceeds the cap; an FI that ignores its
       allowance has its segments dropped whole and counted once; a link
       going down inside a segment gets a close marker and its window back
       when it returns; an idle window is taken back for a waiting link; a
       lane with no room drops segments as room errors; an FI that loses
       cells inside its segments still sees the allowance the PE holds; a cap
       of 40 acts as one window, held by one link at a time, and segments of
       up to 127 cells are kept whole.
   * - ``pe_input``
     - Four inputs with peer models that send in their own phase slot at
       random frame offsets, at full rate. Sessions end inside a segment while
       the peer sends on at full rate and while it stops, links fail inside a
       segment with the cell on the line cut and filled and come back at
       another offset, first cells cut open segments, and outputs go down
       and unicast queues reach their threshold. Every unicast cell for an UP
       output must be kept, every kept cell must start in order within ten
       cycles of its beat 0 with its beats, verdict and descriptor intact,
       every segment must close exactly once with markers that carry its
       group and class, and no cell may find both elastic slots in use.
   * - ``pe_out_sched``
     - Weighted shares against the weights (within 1%), weight zero, an idle
       class, pacing of four picks per frame with one saved pick at most, strict classes over
       weighted ones, multicast alternation, pause inside a segment sending
       exactly the rest of the segment and nothing after it, reset in
       mid-traffic.
   * - ``pe_out_sched_phase_hold``
     - The buffer not ready in half of each output's phase slots, then in
       all of them: a backlogged output still takes four picks per frame
       (within one), using the turn it saved.
   * - ``pe_entry_switch_64``, ``pe_entry_switch_16``
     - The entry switch alone with the two-level arbiters (64 links) and the
       one-cycle arbiters (16 links): entries from every input to random FIs
       and then all to one FI, with random link backpressure. Every entry is
       matched in order per input and FI, and every missing one must be
       counted as a drop.
   * - ``pe_core_4``, ``pe_core_16``
     - ``ats_pe_core`` with an FI-side ``ats_link`` on every port, each FI
       with its own frame offset: training, route table reads, group table
       entries zero after reset, written and read back, unicast cells with
       their end-to-end CRC between every pair, compared whole and in order
       and kept only with a good verdict, bad cells and entries counted,
       cells sent per output and class matched with the cells each FI
       received, control entries switched to the right FI, reachability after
       training, after a route is removed and while a link is down, and a
       link lost in mid-traffic and retrained.
   * - ``pe_group_table``
     - The group table alone: the sweep after reset, 1,100 random table reads
       and writes with no lookups, lookups in half the cycles and a lookup
       every cycle, each command answered within 64 cycles, every lookup
       answered with the entry as it stood, and a reset that clears the
       table.
