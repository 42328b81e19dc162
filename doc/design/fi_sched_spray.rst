VOQ scheduler and spray
=======================

``ats_fi_voq_sched`` keeps the credit state of the FI's 512 unicast VOQs,
requests credit for their backlog, picks one cell per data slot and stamps its
sequence number. ``ats_fi_spray`` gives each picked cell a plane, queues it,
reads it from the cell buffer one data slot after the plane's phase slot and
hands its beats to the plane link. The two units share a private pair of ports: the scheduler
announces each committed cell to the spray (``sched_spray_alloc``) before its
descriptor exists, and the spray answers with ``room`` and, per class, consent
for multicast. The rules seen at the ports are in the specification chapter on
VOQ scheduling and spraying.

Scheduler structure
-------------------

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``ats_fi_voq_sched_seg``
     - Takes segment events, merges them into open steps, closes full steps
       into the step lists
   * - ``ats_fi_voq_sched_intake``
     - Grant queue with the flush operations behind it, the choice of the
       engine's next operation, and the returns in flight
   * - ``ats_fi_voq_sched_engine``
     - One operation per cycle on one queue: takes grants, pops used steps,
       requests the next step, returns credit, loads multicast heads
   * - ``ats_fi_voq_sched_credit``
     - Credit balance of every VOQ in flops, with the eligibility vector
   * - ``ats_fi_voq_sched_select``
     - Eligibility, class choice, round robin per class, rate limit
   * - ``ats_fi_voq_sched_issue``
     - State check, dequeue, sequence stamp, descriptors, multicast heads
   * - ``ats_fi_voq_sched_sweep``
     - Grant lifetime, one VOQ per cycle
   * - ``ats_fi_voq_sched_entry``
     - REQUEST, STATUS and DISCARD entries
   * - ``ats_fi_voq_sched_set``
     - Flag set with a round-robin word scanner, used for the service set and
       the two changed sets

A session flush of a destination runs in the engine as eight flush
operations, one per class, queued behind the grants already taken. The
design chapter on FI sessions describes what they write.

Queues are numbered ``8 * destination + class`` for unicast and ``8 * NUM_FI +
class`` for multicast.

Step lists
~~~~~~~~~~

Each queue owns a linked list in the node RAM, shared by all queues. A list
starts at a sentinel node, the last node the engine consumed, and every node's
entry describes the node after it: next pointer, size in cells and, for
multicast, the group. A list is empty when its tail equals its sentinel, so the
producer and the engine never write the same word. Node ``q`` is queue ``q``'s
first sentinel. Nodes freed by the engine go through a free-node FIFO back to
the producer. Nodes never used are handed out from a counter first, so no RAM
needs a sweep after reset, and per-queue valid flops stand in for the initial
tail and state values.

A unicast segment first joins the queue's open step, a 7-bit register per VOQ.
When it would take the open step past ``STEP_LIMIT``, the open step is closed
into the list and the segment opens the next. A multicast segment is closed
at once, one node per segment, because each carries its own group.

The node RAM holds ``VOQ_CELLS + NUM_QUEUES + 8`` nodes. Every node past the
sentinels holds at least one buffered cell that has not yet been requested (or,
for multicast, loaded), and those cells are distinct, so the lists cannot run
out before the cell buffer does. The eight spare nodes cover freed nodes still
on their way through the free-node FIFO. A checker assertion confirms that a
close always finds a node.

The engine reads the open step only when the list is empty. It takes it two
cycles after reading its size, and cancels the take if the producer touched the
queue in between, because a merge or a close would change the step. A take
and a new segment in the same cycle give the old step to the engine and start
a new one.

Engine
~~~~~~

The engine runs one operation per cycle through six stages. No operation
starts on a queue already in the pipeline, so no stage needs forwarding.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - E0
     - Choose the operation: a grant, a due return, or a queue from the
       service set. Grants and the other two take turns when both wait.
   * - E0r
     - Read the state RAM and the engine's tail copy from the registered
       choice
   * - E1
     - Read the node after the sentinel when the list is not empty. Check
       the grant against G and R, and take the distance of every step end
       from G. Read the balance.
   * - E2a
     - Read the open step. Compare every step end with the credit used so
       far and with the new G, count the used ends, and sum the front and
       returned total for each possible return.
   * - E2b
     - Pop used steps, decide a return, choose the next step (returned cells,
       then the list, then the open step) and check the window. Announce the
       take of the open step.
   * - E3
     - Add the returned cells to the kept ends, write the state RAM and the
       reported totals, adjust the balance, take the open step, free the
       node, set flags

The state RAM entry of a queue holds the sentinel pointer, R, G, the returned
cells waiting to be requested, the returned total and a ring of up to eight
step ends. The ring holds every requested step that is not yet fully used,
granted or not, oldest first, its last entry being R. A step end is popped when
the credit used (G less the balance) reaches it. The first end above G is the E
of the REQUEST entry.

A return needs R equal to G, so every step end in the ring is a segment end of
granted cells. The engine keeps the step in use and returns the whole steps
after it, at most ``REQUEST_WINDOW`` cells, by subtracting them from the
balance, adding them to the returned total and queueing them to be requested
again. The step ends it keeps are moved up by the returned amount, so the ring
again ends at G. Issue of the queue is held while a return is in the engine,
so the balance it reads cannot change under it.

A queue enters the service set when a segment arrives, when its balance runs
out, when a request went through and more backlog waits, after a return, when
the sweep sees it holding credit, and, if its last request was refused only for
want of step slots, each time it issues a cell.

Credit and selection
~~~~~~~~~~~~~~~~~~~~

Balances are 14-bit flops per VOQ with two update ports: the engine adds a
grant's amount or subtracts a return, and the issue stage takes one credit. A
take is written in the cycle after its commit, and every read counts a take
in flight. The engine reads the balance in E1 and gets a take committed in
that same cycle as a separate bit, which E2a adds to the credit used. The
balance to adjust is read a cycle ahead, from the E2b stage's queue, and a
take and an adjustment of the same VOQ in one cycle merge into one write.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - S0
     - Register eligibility: balance non-zero and ``room`` per unicast member,
       head valid and consent per multicast member
   * - S1
     - Per class and group of 16 members, the group's any-bit and first member
   * - S2
     - In data slots with a token: class 7, else 6, else the weighted round
       robin of classes 0 to 5; in every class the first eligible member after
       its pointer, from the home group's bits and the group summaries. The
       chosen class's pointer moves past its pick.
   * - S3
     - State check and commit: balance non-zero, ``room`` this cycle, no
       return in flight, or for multicast the spray's consent. Commit
       announces the cell to the spray, dequeues it and takes the credit. A
       failed check returns the token.
   * - S4
     - Stamp the sequence number, with forwarding for back-to-back cells of
       one queue

The dequeue response arrives ``DEQ_LATENCY`` cycles after S3 (2 to 4, which
is ``BM_DEQ_LATENCY`` when the top connects the buffer manager directly) and
is paired with its stamp from a four-entry FIFO. Descriptors leave from a four-entry FIFO
in data slots only, about three cycles after the commit. The token bucket is
refilled to ``planes_up`` in data slots 0, 8, 16 and 24.

Eligibility is three cycles old at S2, so a VOQ whose last credit was just
taken can be picked again and fails its check at S3. The pointer has moved
past it, so this costs a slot only when it is the one candidate of the highest
class.

Entries
~~~~~~~

The changed sets are flag sets with a round-robin scanner, one word of 16 per
cycle. The refresh sweep is a counter over destination, entry type and class,
with the destination in the low bits and offset by the node number plus one,
and the VOQ of the next step is registered ahead of the choice.
``ats_fi_refresh_pace`` lets one step fall due per
``(7 / 8) * REFRESH / (16 * NUM_FI)`` cycles by a phase accumulator and counts
up to 31 due steps. A step of a VOQ never used is taken without an entry.
Discard notes are paired in a register when consecutive notes share a flow
(waiting up to 16 cycles for the second) and queued in a RAM FIFO of
``NUM_PLANES * (QUEUE_DEPTH + 16)`` entries, enough for every cell queued or
given to every plane. The order is discards, a due refresh step (alternating
with changes, or first while the sweep lags its pace by more than three
steps), changed requests, changed status.

Spray structure
---------------

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``ats_fi_spray_alloc``
     - One pointer per destination over its healthy planes
   * - ``ats_fi_spray_queue``
     - Plane queue with same-slot pass-through
   * - ``ats_fi_spray_plane``
     - Read start after the plane's phase slot, stamp merge and CRC fold, beat
       delivery to the link, release, discard note
   * - ``ats_fi_spray_mcast``
     - Multicast map, hash, epoch, registrations, session counts,
       allowance, open segments
   * - ``ats_fi_spray``
     - Health and masks, allocation records, reservations, room

The plane registers each beat before the link. A beat read in the last data
slot of a frame waits in a hold register through the control slot, so the
beats of a cell reach the link on consecutive cycles but for the control
slot, which costs a 258-bit register per plane. The CRC fold is an XOR tree of
the 21 stamped bits into the 32 CRC bits.

The multicast map block tables the plane of each of the eight hash values
whenever it takes a map, from a staged copy of the usable set, so a head
segment's plane is a table lookup of its group hash. Each class keeps its own
open segment (plane, epoch, cells left), and a plane is busy while any class
holds an open segment on it. A class whose head maps to a busy plane waits
for that segment to complete, so cells of two segments never share a plane
queue. A start sets the busy bit in the next cycle, before the scheduler can
commit another start. The checker ``ats_fi_spray_mcast_chk`` asserts one open
segment per plane and that a class starts a segment only when its last one is
complete.

For the allowance, each class registers its head segment on its plane once
the plane is settled (a flag, the plane and the length per class). A plane's
wanted count is its started count plus the lengths registered on it, summed
over the eight classes and registered, so a start or a registration given up,
which moves a length from the registrations to the started count, leaves it
unchanged. At most one registration is given up per cycle, the lowest class
first. The room of each plane (127 cells less its wanted count's lead on the
ALLOW total) and whether each class's registration is covered are
registered, to keep the two subtractions off the start and registration
paths. A registration reaches the wanted count a cycle after it is taken,
so a plane takes no registration in the two cycles after one, and a segment
can start from the second cycle of its registration. The registrations use
a copy of each class's head registered beside its plane, and the plane's
session a cycle late, because both come late in the cycle from the
scheduler and the links. The sent count is reported from the plane read path: each plane flags
a multicast first cell that it reads for the link, with its length, and a
per-plane count of started segments not yet read (up to 24, the plane queue
and the allocation records) lets the sent count take the started count
whenever that count is zero. A registration given up while segments of the
plane are still queued therefore reaches the PE only once they have been
read, and may wait as long as multicast keeps the plane queue busy. All
counts of a plane are held at zero while it is out of session.

Each plane read path remembers the first number of the last multicast segment
it read and whether that read was sent. The first multicast cell it discards
that is not a segment's first cell, while that segment was sent, gives a cut
(plane, class, first number, discarded number) to the entry hub. Reads start
in the planes' own phase slots, so at most one plane gives a cut per cycle.

The allocator gives a plane when the scheduler commits, not when the
descriptor arrives. The plane is kept in an allocation record FIFO (16
entries) until the descriptor comes, and the plane's reservation count covers
the cell in between. ``room`` for a destination compares queued plus reserved
cells of its next plane with the queue depth, from registers, so the
scheduler's commit in the same cycle sees every earlier commit. No margin for
cells in flight is needed, and an overflow cannot happen while the scheduler
honours ``room``. An arrival that finds its plane queue full all the same is
lost and raises ``spray_csr_queue_over`` for one cycle, which sets bit 11 of
``ERR_STATUS``.

The plane queue passes an arriving descriptor straight through in a slot where
the plane drains and the queue is empty, and accepts an arrival into a full
queue in a slot where it drains, as the bound analysis counts them. Without
this, a queue would need one entry more than N - ceil(N/K).

A plane purges while its link is not UP and until its queues and reservations
are empty. A purging plane is out of every mask and pops one entry in each of
its slots without waiting for ``tx_cell_ready``. It still starts the buffer
read, and releases the cell after the last beat, so releases of all planes
keep their distinct slots and never meet. The beats of a purged read are not
sent.

Four-plane builds
~~~~~~~~~~~~~~~~~

With four planes a link still drains once per eight data slots while the
scheduler may issue one cell per two slots. Planes 0 and 2 drain in even slots
and planes 1 and 3 in odd ones, so no spacing of arrivals lines up with all
four as the bound analysis assumes, and an even plane can need one entry more
than N - ceil(N/K) under that pattern. The four-plane build relies on the room
rule, which counts reserved cells, to stay within the depth. The bound under
the arrival model is tested and proved for eight planes (and at the proof
sizes).

RAMs and flop arrays
--------------------

Sizes are for the full build, 64 FIs and 32,768 buffer cells.

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Accesses per cycle, worst case
   * - Node RAM
     - 33,296 x 35
     - one write (close), one read (engine E1)
   * - Free-node FIFO
     - 33,296 x 16
     - one push (engine), one pop (close)
   * - Tail RAM, two copies
     - 520 x 16 each
     - one write (close) to both, one read each (intake, engine E0r), same
       address bypassed
   * - Engine state RAM
     - 520 x 188
     - one read (E0r), one write (E3), never the same queue
   * - Sequence RAM
     - 520 x 12
     - one read (S3), one write (S4), same address bypassed
   * - Reported totals RAM
     - 512 x 42
     - one write (E3), one read (entry choice), bypassed
   * - Next-sequence RAM
     - 512 x 12
     - one write (S4), one read (entry choice), bypassed
   * - Age RAM
     - 512 x 8
     - one read and one write, different VOQs
   * - Discard FIFO
     - 576 x 33
     - one push, one pop
   * - Balances (flops)
     - 512 x 14
     - two reads, two writes
   * - Open steps (flops)
     - 512 x 7
     - one read-modify-write, one take, one read
   * - Plane queues (flops)
     - 8 x 56 x 46 unicast, 8 x 8 x 46 multicast
     - one write (arrival), one read per plane in its slot

Timing
------

Both units meet 450 MHz in ``make synth`` at 64 FIs. Most of the scheduler's
long paths came from wide reads and decoders hanging off one register: a
9-bit queue number that selects among 512 balances or flags and also decodes
into 512 flag writes is slow without repair. The fixes keep the function at
the ports and add no cycle to the issue of a cell.

.. list-table:: Paths fixed in the RTL
   :header-rows: 1

   * - Path
     - Fix
   * - Engine choice, through the busy compare, to the state and tail reads
     - The choice is registered (E0r) before the reads, and the busy compare
       covers six stages.
   * - Issue commit to the balance write, the sweep's used flags and the
       service set
     - The take is written a cycle after the commit and counted by every
       read in the meantime. The notes of use and exhaustion are registered
       before the flag sets. The returns in flight, which hold the issue,
       have a pipeline of their own.
   * - E3 queue number to the balance adjust
     - The balance is read a cycle ahead into a register, the merge with a
       take is decided a cycle ahead, and the write uses its own copy of the
       queue number.
   * - Segment intake through the open step and the close to the tail RAM
     - The open step and the tail flag are read a cycle ahead with the
       writes of that cycle forwarded, and the engine matches segments a
       cycle ahead from the intake.
   * - Engine E2a and E2b
     - The grant check, the step end distances from G and the sums of each
       possible return move one stage earlier, and the returned cells are
       added to the kept ends at commit.
   * - Flag decoders on the E3 queue number
     - They take a copy of the queue number, so the registers compared by the
       pipeline stay lightly loaded.
   * - Spray multicast head to its plane
     - The plane of each hash value is tabled when a map is taken.
   * - Engine choice register, loaded by the state and tail RAM address pins
       and the state flag lookup, to the busy compare and the want set
     - The reads take a copy of the chosen queue number of their own.
   * - Service pick through the busy compare to the return take and the
       return FIFO count
     - The return take is written without the service pick, which cannot
       change it.

Assertions
----------

``ats_fi_voq_sched_chk`` checks that every unicast cell issues with credit and
room and every multicast cell with consent, one pick per data slot,
descriptors only in data slots, dequeue and allocation together, every
dequeue answered exactly ``DEQ_LATENCY`` cycles later and matching its
stamp's queue, no overflow of the stamp,
descriptor, free-node, discard and entry FIFOs, a free node for every close,
no return above the balance, at most eight step ends, only the three owned
entry types, and the valid-ready rules on the entry port.

``ats_fi_spray_chk`` checks allocations against room, health and consent, the
allocation record FIFO, descriptor order and type, one release and one discard
note per cycle, reads only in the plane's read slots and only toward a link
that is up, beat 0 only in the link's ready cycle, the queue bound and no refused arrival on every plane, removal from every
mask the cycle after a link leaves UP, and no purging plane in a mask.
``ats_fi_spray_alloc_chk`` checks the rotation: under an unchanged mask each
grant to a destination takes the next healthy plane after its last one.
``ats_fi_spray_queue_chk`` checks each plane queue against a reference queue,
its bound and that no drain slot is wasted.

The spray checker's room assertion is off when the plusarg
``+spray_arrival_model`` is given. Only the eight-plane arrival-model test uses
it, because that test drives the spray outside the scheduler's contract on
purpose.

Proofs
------

``formal/spray`` proves, with ``make formal``, the allocator and the plane
queue unchanged in two harnesses. ``ats_fi_spray_rr_formal`` lets every mask
and allocation be free and watches one destination. ``ats_fi_spray_bound_formal``
gives every destination every plane, at most one arrival per slot to any
destination, and drains plane ``p`` in slots ``p``, ``p + K`` and so on. The
bound harness also asserts the potential that carries the induction: with
``b`` the sum over destinations of the arrivals still owed to the plane before
its pointer reaches it, and ``u`` the slots since its last drain, ``K * queue <=
b + (u == 0 ? K - 1 : u - 1)``.

.. list-table:: Results of ``make formal`` for ``formal/spray``
   :header-rows: 1

   * - Task
     - Property
     - Engine
     - Result
   * - ``rr_4x4``
     - every grant healthy, and the last ``k`` grants under one mask cover it
       (four destinations, four planes)
     - abc pdr
     - proved
   * - ``rr_2x8``
     - the same at two destinations and eight planes
     - abc pdr
     - proved
   * - ``bound_4x2``
     - queue at most N - ceil(N/K) = 2, no arrival refused (N = 4, K = 2)
     - k-induction, depth 4
     - proved
   * - ``bound_8x4``
     - queue at most 6, no arrival refused (N = 8, K = 4)
     - k-induction, depth 4
     - proved

With the bound lowered by one, both bound tasks fail in their base case, so the
bound is reached.

Tests
-----

The scheduler testbench has models of the buffer manager (splice and dequeue
with its latency), the spray (room, planes up, multicast consent, discard
notes) and a destination that grants up to E or up to R. It checks every cell
against the credit granted, the order and sequence of every queue, request
totals and segment ends at segment ends, the request window, and at the end of
each test that every cell was requested once plus once per returned credit and
every grant was used or returned. The spray testbench has models of the
scheduler (commits against room, descriptors after a delay), the buffer manager
(beats at the read latency in data-slot time, releases) and the links (state,
ready, reachability, allowance), and checks every beat and stamp against the
stored cell, the rotation of every destination, the plane of every multicast
segment and the allowance. Both run in Verilator and in the simulator with all
checkers bound.

.. list-table:: Unit tests (``make test``, 80 runs, all passing but the known issues)
   :header-rows: 1

   * - Test
     - What it shows
   * - ``fi_voq_sched_random``, ``_seed5``
     - Random unicast and multicast traffic with room flickering
   * - ``fi_voq_sched_random_returns``, ``_returns_seed3``
     - Short lifetimes, slow grants and room outages, so returns mix with
       traffic (240 credits returned in the first)
   * - ``fi_voq_sched_shares``
     - Weights 1 to 6 give 93, 186, 279, 370, 460 and 552 cells in 1,940;
       class 7, then 6, takes every slot while it holds credit
   * - ``fi_voq_sched_round_robin``
     - Four destinations of one class served 145 or 146 times each over 582
       cells
   * - ``fi_voq_sched_rate``
     - Two planes up: 8 cells per frame; no planes: none
   * - ``fi_voq_sched_room``
     - No cell to a destination without room, the others served
   * - ``fi_voq_sched_back_to_back``, ``_seq_wrap``
     - One VOQ issuing in consecutive slots, past a sequence wrap
   * - ``fi_voq_sched_lifetime``
     - Unused grant returned after 626 cycles with a 600-cycle lifetime,
       requested again, the step in use kept
   * - ``fi_voq_sched_refresh``
     - Longest gap between refreshes 223 cycles against an interval of 400,
       new segments requested within 14 cycles, ahead of the sweep
   * - ``fi_voq_sched_refresh_full``
     - 64 FIs at the reset ``REFRESH`` of 4,096, 94 % of data slots used, the
       hub taking 64 entries in 99 cycles (four per control beat): longest
       gap between refreshes 3,588 cycles, longest wait of a changed request
       212 cycles (the larger of the two simulators)
   * - ``fi_voq_sched_refresh_full_three``
     - As above with 48 entries in 99 cycles (three per control beat): longest
       gap 3,602 cycles, but a changed request waited 2,758 cycles in the
       simulator (789 in Verilator) against the test's bound of ``REFRESH`` /
       2. It fails and is a known issue.
   * - ``fi_voq_sched_discard``
     - 40 notes named in 29 entries, 11 of them pairs
   * - ``fi_voq_sched_mcast``
     - Multicast held without consent, segments with their length and numbers
   * - ``fi_voq_sched_reset``
     - Reset in mid-traffic, numbering and requests start again
   * - ``fi_voq_sched_flush``, ``_flush_seed4``
     - Eleven session flushes in mid-traffic: every cell sent once over the
       sessions, numbering from 0 and no cell without a new grant
   * - ``fi_voq_sched_late_random``, ``_returns``, ``_rate``, ``_room``,
       ``_back_to_back``, ``_mcast``, ``_flush``
     - The tests above with the dequeue answered three cycles after the
       request, as behind a request register in the top
   * - ``fi_voq_sched_bound_back_to_back``, ``_bound_random``
     - The dequeue answered four cycles after the request, the longest the
       stamp FIFO takes, with one VOQ issuing in every data slot
   * - ``fi_spray_rotation``, ``fi_spray8_rotation``
     - Each destination's next plane, also with one plane out of reach
   * - ``fi_spray_bound``, ``fi_spray8_bound``
     - Every allocator synchronized on one plane. Eight planes under the
       arrival model reach exactly the bound of 14 and never pass it; four
       planes under the room rule stay within 3.
   * - ``fi_spray_link_down``, ``fi_spray8_link_down``
     - A link drops with queues full: cells discarded, named and released,
       none sent again, none allocated to the plane 64 cycles later
   * - ``fi_spray_removal``, ``fi_spray8_removal``
     - Last allocation to a plane after its link left UP, over eight drops:
       at most one cycle
   * - ``fi_spray_mcast``, ``fi_spray8_mcast``
     - Segments whole on the hashed plane, allowance never passed and holding
       segments back when scarce, a plane missing one FI leaving the map with
       one new epoch, an FI no plane reaches ignored
   * - ``fi_spray_random``, ``fi_spray8_random``
     - Mixed traffic with transmit backpressure

Every spray test also fails on any cycle in which ``spray_csr_queue_over``
is raised. Every spray test checks each sent cell's header CRC against the
testbench's own bytewise CRC-32 of the cell as sent, with cells stored as the
packer stores them (CRC formed with the late fields zero). It also checks that
beat 0 goes out only while ``tx_cell_ready`` is high, that no beat goes out in
the control slot and that no data slot inside a cell is left empty. A cell
refused at beat 0 must be released and is accepted only if the link was not
ready at some point since its read started.

Not built or limited
--------------------

* The flag bits of every entry are zero. Session entries come from
  ``ats_fi_session``.
* A return keeps the whole step in use, not just the rest of its segment as the
  protocol model does, so a starved VOQ may hold up to one step of credit.
* A return happens only when R equals G, and returns at most
  ``REQUEST_WINDOW`` cells at a time.
* At most eight steps per VOQ may be outstanding, requested or granted but not
  used. A VOQ refused for this alone is woken by each cell it issues.
* At three addressed entries per control beat, the refresh at the reset
  ``REFRESH`` takes most of the scheduler's entry slots, and changed entries
  waited up to 2,758 cycles. The link carries four unless a link-local entry is
  due.
* A flush keeps the rest of a segment whose first cells were sent and sends
  it in the next session, where the destination discards it (see the credit
  protocol chapter).
* A cell refused at beat 0 by a link that lowered ``tx_cell_ready`` after the
  read started is lost without a DISCARD entry.
* The grant queue drops a grant entry when four are waiting. The next refresh
  of that grant replaces it.
* Multicast: one open segment per class and per plane, a two-cycle gap
  between segment starts, multicast queues of eight cells, and multicast cells
  discarded at a dead plane are not named. Unicast cells carry the current
  epoch.
* Synthesis meets 450 MHz for both units at 64 FIs (``make synth``). The
  scheduler's tightest paths are the engine's E2b step shift and the S3
  commit.
