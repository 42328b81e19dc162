Egress credit scheduler
=======================

``ats_fi_credit_sched`` is the destination side of the credit protocol in the
FI. It takes the REQUEST, STATUS and DISCARD entries that sources address to
this FI, keeps the counts of every flow (source FI and class), grants credit
for whole segments within the credit pool and the limits, and sends the
cumulative grant total of every flow back in GRANT entries. It decides at most
one grant per cycle.

Flow state
----------

A flow is numbered ``8 * source + class``, so the full size has 512 flows. Its
state is kept in RAM, split by the path that writes it, so that every RAM has
one writer:

.. list-table::
   :header-rows: 1

   * - RAM
     - Writer
     - Fields
   * - Taken counts (two copies)
     - entry path
     - request total R, segment end E, returned total, next sequence number
   * - End counts (two copies)
     - credit-end path
     - cells whose credit ended, cumulative
   * - Grant state
     - grant path
     - grant total G, DWRR deficit, end count at the last flush
   * - Grant totals
     - grant path
     - copy of G read for GRANT entries
   * - Source weight
     - table port
     - weight of table 2, reset 1

A count is taken only when it is ahead of the count already held by 1 to
8,191, so stale, repeated and reordered entries have no effect. The credits
outstanding of a flow are derived, never stored:
``G - returned - (ended - ended at the last flush)``, all modulo 2^14. The
second copy of each count RAM gives the grant path a read port of its own.

The pool count and the per-class counts of credit outstanding are registers.
They rise by the amount of each grant and fall by each return and credit end.
The room under the pool, the total limit and each class limit is kept in a
register, so the decision only compares. The pool itself is ``CREDIT_POOL``
times the number of UP bits in ``link_up``, counted and multiplied in two
registered steps. The pool room is formed from it afresh every cycle, so a
shrunken pool gives a negative room that no grant fits until enough credits
end. Nothing is reclaimed.

Grant decision
--------------

A grant raises G to R or to E, and never to any other value. A target fits
when its amount is within the pool room, the total room (credits outstanding
plus egress unicast occupancy under ``TOTAL_LIMIT``), the class room and the
source cap (credits outstanding of the flow under ``SOURCE_CAP``). A strict
flow takes R when it fits, else E when E is ahead of G and fits. A weighted
flow takes R only when R fits and its deficit covers the amount, else E when E
is ahead of G and fits.

Classes 7 and 6 are strict priority, with round robin over the sources of each.
Classes 0 to 5 are served by deficit round robin over all their flows, with the
deficit counted in cells. Each flow receives a quantum of ``weight * 16`` cells
once per round, and is served while its deficit is positive. A grant subtracts
its whole amount. Only a grant to E can exceed the deficit, by less than one
segment, and the debt is carried to later rounds. A round ends when no
weighted flow with a request still has a positive deficit, and every flow is
then marked for a new quantum. A weight written through the table is read
when the flow next receives its quantum, so a change takes effect at the next
round. The weight moves no credit count. A flow that has no request left
keeps a debt and drops a surplus.

Granting R beyond the deficit let a flow run a whole request (up to
``REQUEST_WINDOW`` plus a segment) ahead of its weight, and the shares then
settled only over many rounds. E is not ahead of G in the round trip between
a grant to E and the REQUEST entry that names the next segment end. A weighted
flow whose R exceeds its deficit in that time takes its quantum, keeps its
deficit and leaves the round. It is checked again in the next round, by which
time its deficit has grown by a quantum or its REQUEST entry has arrived. The
deficit stays below the largest request plus one quantum, because R is
granted once the deficit covers it.

A flow whose smallest target does not fit is parked, except the holder of
the destination: its parked bit keeps it out of the pick until a wake clears
the bit. What it holds depends on what stopped it.

* Held by its own cap, or by a static limit (its smallest target above
  ``SOURCE_CAP``, ``TOTAL_LIMIT``, its ``CLASS_LIMIT`` or the pool), it holds
  nothing and keeps its deficit and its quantum bit.
* Short of its class room, it takes the class hold of its class, with the
  amount it waits for.
* Short of pool or total room, it takes the destination hold and is not
  parked, because it is the only flow left in the pick and is checked again
  every few cycles.

A strict flow whose segment end is not known yet and whose request total is
above a static limit takes a hold in the same way, because its next REQUEST
entry will usually name a segment that fits.

A class hold keeps every other flow of that class out of the pick, and the
destination hold keeps every flow but the holder out of it. Stage 3 also
checks the holds, since a pick can be in flight when a hold is set. The
holds are the only state shared between flows. A flow blocked by its class
room therefore never stops another class, and a 39-cell segment waiting for
total room is not overtaken by 16-cell ones, because no other grant can take
the room it waits for.

These clear the parked bit:

* a REQUEST entry that moves the flow's counts,
* a credit end or a return of its own,
* a flush of its source,
* for the holder of a class, its amount fitting the class room, compared
  every cycle from registers,
* for every parked flow, a change of ``CREDIT_POOL``, ``TOTAL_LIMIT``,
  ``SOURCE_CAP``, a ``CLASS_LIMIT`` or the pool. This wake lasts 8 cycles, which
  covers the two steps of the static limits and the checks past them, so a
  check that read the old limit cannot park a flow after the wake.

A check whose flow had an entry taken or a credit end counted after its read
does not park the flow, because the wake of that change may have come before
the park. A holder that is checked and no longer waits on shared room, or is
flushed, drops its hold. A flow short of the pool that held its class moves
to the destination hold, and the reverse.

A holder that is granted may not take a hold again for 8 cycles. Its own
checks, picked while the hold kept every other flow out of the pick, reach
stage 3 before the others can, and without this rule it took every hold in
turn and starved the other strict flows of its class. Such a check is
treated as held off. A weighted flow whose deficit is spent takes its
quantum and leaves the round even when a hold keeps it off, because a flow
with a debt that is always held off would otherwise never get back to a
positive deficit.

A weighted round ends when no flow with a request is left in it, not counting
parked flows or the flows of a class under a class hold. No round starts
while the destination hold is taken. A parked flow keeps its deficit and the
quantum bit of its round, and a new round only sets that bit again, so a flow
that has been passed over for many rounds comes back with one quantum. A
flow held by its cap for good receives only what its credits outstanding
carry, whatever its deficit, so the reset ``SOURCE_CAP`` of 264 is set to
cover a flow's share of the pool plus its longest segment (the credit
protocol chapter gives the rule). With 39-cell segments a cap of 176, half
the pool, lets a weight-4 source among weights 1:1:2:4 hold at most 156
credits, and it then receives about 0.39 of the cells instead of 0.5.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - P0
     - One round-robin tree per class (groups of 8 sources, registered group
       winners). Class 7, then class 6, then round robin over the weighted
       classes.
   * - P1
     - Recheck the pick against the current flow bits. Read the grant state,
       the taken counts, the end count and the weight.
   * - P2
     - Bypass, then compute the amounts to E and R, the credits outstanding,
       the cap room, the deficit with and without a new quantum, before
       and after either amount, and whether a hold keeps the flow off.
   * - P3
     - Compare with the rooms, decide, write the grant state, update the
       counts, the rooms, the flow bits and the holds.

The pipeline is ``ats_fi_credit_sched_grant``. The decision at P3 drives two
modules of its own. ``ats_fi_credit_sched_room`` keeps the pool and class
counts, the rooms, the pool of the UP links, the static limits and the wake
on a limit change. ``ats_fi_credit_sched_hold`` keeps the destination and
class holds, the class wakes and the holder granted last. Both give the
pipeline registers only.

The flow bits (request pending, in the round, quantum due and parked) are
flops, read at P1 and P3. A registered mask of the flows the holds allow is
ANDed into the pick, one cycle behind the holds. Whether stage 3 is held off
is decided in stage 2, from the holds and the hold that the decision in stage
3 sets in that cycle. A hold released in that cycle still holds the next
check off, which only delays it. The read-after-write hazards are handled as
follows:

.. list-table::
   :header-rows: 1

   * - Hazard
     - Handling
   * - Same flow at P1 and P2
     - The younger pick is dropped at P1. The flow keeps its request and is
       picked again.
   * - Same flow at P1 and P3
     - The read is suppressed and P2 takes the written grant state from a
       register (bypass).
   * - Entry or credit-end write to the flow in the read cycle
     - Read suppressed, written value taken by bypass.
   * - Entry or credit-end write to the flow after the read
     - The older counts are used. They can only make the grant smaller or the
       outstanding count larger, so the decision stays safe. A request
       written after the read keeps the flow pending.
   * - Flow bits changed by an older decision
     - Read at P3 from the flops, after the older decision has written them.

The decision stage is the long path: the compares with the rooms, the
decision, and the change of each room that the decision selects. Three
things keep it within the clock. The class of the flow is decoded one stage
early, so the class room and the class counts are selected by a registered
one-hot class. The change is summed once for the decided class and written
into that class alone, and the class count after a grant to either target or
a flush is summed alongside the decision, which selects one. The static limits are reduced to the lowest one per
class in two registered steps, and the smallest target is compared with it
in stage 3 from registered amounts. The deficit after either target, with
and without a new quantum, is formed in stage 2, and the decision only selects
one. Whether the deficit covers R is the sign of that difference, so the
choice between R and E adds one gate to the decision.

Credit ends and limits
----------------------

A credit end is counted in the end RAM two cycles after it arrives and
released to the pool and the rooms in the same cycle. The release reaches the
total room in the cycle in which the egress occupancy first shows the cell,
never before it, so the sum of credits outstanding and occupancy never dips
below its true value, and the limits hold. A STATUS entry with a returned
total ahead releases the difference at once.

GRANT entries
-------------

Every grant writes its flow into a changed set: a FIFO of flow numbers with one
bit per flow, so a flow is queued once however often it changes. The bit of
the flow that reaches the decision next is looked up a cycle early, as it
will stand after that cycle, so the decision only gates the write. A changed
flow that finds the FIFO empty is held in a register instead, because the
FIFO's prefetch takes three cycles to pass a flow. The register is read
before the FIFO and is always older than its contents, so the set keeps its
order. A refresh
sweep visits every flow at a paced rate, one pass in seven eighths of
``REFRESH``, and sends an entry for every flow that has been granted since its
last flush. It steps through the sources fastest, starting after this FI's own
node number, so the sweeps of all FIs address different sources at any one
time and no PE output queue takes a burst of them. Changed flows go first, but
a step that is due takes every other slot, and every slot while the sweep is
more than three steps behind its pace.

The pace is kept by a phase accumulator (``ats_fi_refresh_pace``, shared with
the VOQ scheduler): each cycle adds the number of sweep steps, and a step falls
due each time the sum passes the pass length, with up to 31 due steps counted.
A pass of 512 steps therefore takes 3,584 cycles at the reset ``REFRESH`` of
4,096, whatever the load, and two entries of a flow are at most that apart plus
the time the sweep lags its pace. The hub gives the credit scheduler every
third slot while the VOQ scheduler also waits, so at 64 FIs with every data
slot full it takes 32 GRANT entries in 99 cycles, of which the sweep needs 15.

.. list-table:: Worst resend time at 64 FIs (``make test``)
   :header-rows: 1

   * - Test
     - ``REFRESH``
     - Hub
     - Segments
     - Worst gap between two entries of a flow
     - Worst wait of a changed total
   * - ``fi_credit_refresh_full_4096``
     - 4,096
     - 32 entries in 99 cycles
     - 1 cell
     - 3,595 cycles
     - 342 cycles
   * - ``fi_credit_refresh_full_4096_three``
     - 4,096
     - 24 entries in 99 cycles
     - up to 16 cells
     - 3,622 cycles
     - 401 cycles
   * - ``fi_credit_refresh_full_1024``
     - 1,024
     - every cycle
     - 1 cell
     - 902 cycles
     - 78 cycles
   * - ``fi_credit_refresh_full_seg16``
     - 1,024
     - every cycle
     - up to 16 cells
     - 898 cycles
     - 24 cycles

In these runs every one of the 512 flows has been granted once and one
weighted flow of every source keeps changing. Each figure is the larger of
the two simulators.

Credit loop latency
-------------------

At the throughput target the fabric is bound by credit, so every cycle that a
REQUEST, a GRANT or a cell spends in an FI on its way round the credit loop
costs throughput. ``make latency`` runs the eight-plane fabric at light load
with a probe bound into every FI, which logs each entry and cell at the PCS
ports and at the unit ports, and gives the cycles of each FI's part of the
loop. The table gives ``fabric_latency_unicast`` (four packets on each host
port, seed 2) as minimum, median and maximum.

.. list-table:: The FI's parts of the credit loop (``make latency``)
   :header-rows: 1

   * - FI
     - From
     - To
     - Cycles
   * - Destination
     - REQUEST on the PCS input
     - its GRANT on the PCS output
     - 20, 20, 50
   * - Destination
     - REQUEST on the PCS input
     - the credit scheduler's entry port
     - 6, 6, 9
   * - Destination
     - REQUEST on the PCS input
     - its GRANT out of the credit scheduler
     - 16, 16, 32
   * - Source
     - GRANT on the PCS input
     - the VOQ scheduler's entry port
     - 6, 6, 8
   * - Source
     - REQUEST taken from the VOQ scheduler
     - the PCS output
     - 4, 4, 33
   * - Destination
     - beat 0 of a unicast cell on the PCS input
     - its credit end at the credit scheduler
     - 14, 17, 21
   * - Destination
     - beat 0 of a unicast cell on the PCS input
     - the pool room with its credit
     - 18, 21, 25

Five of the cycles from a REQUEST to the credit scheduler are the link's,
which the plane link chapter of the specification fixes. At light load an
entry leaves in an extra control beat of an idle link. Under load it waits
for the next control slot, up to a frame. The spread of the cell's figures
comes from the egress write slots, which each plane takes in turn.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``cfg``
     - in
     - ``fi_cfg_t``
     - ``credit_pool``, ``class_limit``, ``total_limit``, ``source_cap``,
       ``refresh_interval``, ``node_id``
   * - ``link_up``
     - in
     - ``NUM_PLANES`` bits
     - The FI's own plane links that are UP, which set the pool
   * - ``hub_credit_entry_valid``, ``hub_credit_entry``
     - in
     - ``ctrl_entry_t``
     - REQUEST, STATUS and DISCARD entries, at most one per cycle
   * - ``egress_credit_end_valid``, ``egress_credit_end``
     - in
     - ``credit_end_t``
     - One credit end per cycle
   * - ``egress_credit_occupancy``
     - in
     - 8 x 16 bits
     - Unicast cells held in the egress buffer per class
   * - ``credit_hub_entry_valid``, ``credit_hub_entry``,
       ``credit_hub_entry_ready``
     - out, out, in
     - ``ctrl_entry_t``
     - GRANT entries
   * - ``credit_reseq_status_valid``, ``credit_reseq_status``
     - out
     - ``source_status_t``
     - A next sequence number that was taken (ahead of the last one), two
       cycles after its entry. It cannot be refused.
   * - ``credit_reseq_discard_valid``, ``credit_reseq_discard``
     - out
     - ``source_discard_t``
     - Every DISCARD entry taken, two cycles after it. It cannot be refused.
   * - ``table_req_valid``, ``table_req``, ``table_req_ready``
     - in, in, out
     - ``table_req_t``
     - Table 2 commands. Ready is low during initialization and a flush.
   * - ``table_rsp_valid``, ``table_rsp``
     - out
     - ``table_rsp_t``
     - Two cycles after the command, the entry as it now stands
   * - ``flush_valid``, ``flush_source``, ``flush_ready``
     - in, in, out
     - FI number
     - Drop every flow of one source and return its credit to the pool
   * - ``init_done``
     - out
     - logic
     - The initialization sweep of ``NUM_FI * 8`` cycles has finished
   * - ``entry_dropped``
     - out
     - logic
     - An entry arrived in a flush cycle and was not taken
   * - ``conservation_error``
     - out
     - logic
     - The pool count or a class count of credit outstanding is below zero,
       which only lost conservation causes. It is a level and feeds error
       status bit 12.

Entries and credit ends are ignored until ``init_done``. Entries from a source
at or above ``NUM_FI`` are ignored.

Flush and session restart
-------------------------

The session state is kept in ``ats_fi_session`` (see the design chapter on
FI sessions), which drives the flush port of this unit. The entry hub passes
an entry to this unit only while the session of its source is UP, so the unit
itself ignores the entry flags. A flush freezes the source (its entries are
dropped and its flows are not picked), waits for the grant path to drain,
then clears the eight flows one per cycle. Each clear releases the flow's credits outstanding
from the pool and the class count, zeroes R, E, the returned total, the next
sequence number, G and the deficit, and records the current end count as the
new base. The grant totals of zero are sent in GRANT entries.

The egress must not send a credit end for a cell of the flushed session after
the flush, because the flush has already released that credit. The session
unit asks this unit for the flush only after the egress has taken its own.

Verification
------------

The unit tests are in ``dv/unit/fi_credit_sched`` and run with
``make test`` (or the runner with the filter ``^fi_credit``). The testbench
holds a source and egress model of its own and checks every cycle, from that
model alone, that the pool, the total and class limits and the source cap are
never exceeded, that every GRANT total lands on a requested segment end or
the request total and never moves back, and that status and discard reports
match the entries sent. At the end of each test every credit must have ended
or been returned, and the whole pool must then be granted to one flow again,
which shows that no credit was lost.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``fi_credit_random``, ``fi_credit_random7``
     - 32 flows with bursty random segments, stale and repeated entries,
       returns, discards, random output ready
   * - ``fi_credit_reset``
     - As above, with a reset in mid-traffic
   * - ``fi_credit_dwrr``
     - Weights 1:1:2:4 in class 2, shares within 2% over 20,000 cells
   * - ``fi_credit_weight``
     - As above, then weights 4:2:1:1 written with credits outstanding
   * - ``fi_credit_strict``
     - Classes 7, 6 and 0 backlogged: no lower class is granted while a
       higher one waits
   * - ``fi_credit_refresh``
     - Unchanged grants repeated at the refresh interval
   * - ``fi_credit_flush``
     - One source flushed in mid-traffic
   * - ``fi_credit_refresh_full_1024``, ``fi_credit_refresh_full_seg16``
     - 64 FIs: every flow granted once, one flow per source kept changing, the
       hub taking an entry every cycle; no flow waits longer than ``REFRESH``
       (1,024) between two entries, and no changed total waits more than two
       slots per changing flow plus 8
   * - ``fi_credit_refresh_full_4096``, ``fi_credit_refresh_full_4096_three``
     - As above at the reset ``REFRESH`` of 4,096, with the hub taking the
       credit scheduler's share of four (three) addressed entries per control
       beat on eight links
   * - ``fi_credit_dwrr_backlog``
     - Four sources always backlogged in class 0 with weights 1:1:2:4,
       39-cell segments, a request window of 128, the reset pool and limits
       and a source cap equal to the pool, each source sending as soon as it
       holds credit: shares within 2% over 20,000 and 80,000 cells
   * - ``fi_credit_dwrr_backlog_cap``
     - As above with the reset ``SOURCE_CAP`` of 264
   * - ``fi_credit_cap_hold``
     - As above, but the weight-4 source never sends, so it stays at its cap:
       the other three share the egress's one write a cycle by their weights
       and are granted at least 0.95 cells a cycle
   * - ``fi_credit_strict_block``
     - A class 7 segment above the pool, then a class 7 flow held by its own
       source cap: classes 6 and 0 keep at least 90% of what they get alone,
       and half of the room left by the cap; the parked segment is granted
       once the pool is raised
   * - ``fi_credit_cap_beside``
     - A class 0 flow, then a class 7 flow, that keeps its credit unsent at
       its cap beside three flows that can be granted: the others are
       granted at least 3,800 cells in 4,000 cycles, with no gap over 100
       cycles
   * - ``fi_credit_class_block``
     - Class 0 cells stay in the egress until class 0 reaches its limit:
       no class 0 grant, and classes 1 and 7 keep at least 90% of what
       they got before
   * - ``fi_credit_total_mix``
     - A source with 39-cell segments among three with 16-cell ones, equal
       weights, at the total limit: each share within 2% of the model's
   * - ``fi_credit_dwrr_capped``
     - Weights 1:1:2:4, a pool of 96 and a cap of 80, with the weight-4
       source keeping its credit unsent from cell 6,000 to 12,000 of the
       window: each share within 2% of a model that shares each grant by
       weight among the sources not held by their cap
   * - ``fi_credit_pool_links``
     - Sources keep their credit while the UP links go 8, 4, 8 and 1: the
       credits outstanding settle at the pool, credit above a shrunken pool
       is kept, and no grant is made until the credits outstanding fall
       below it
   * - ``fi_credit_limit_wake``
     - A class 7 segment above its class limit, a weighted one above the
       source cap and one above the pool of one link: each is granted
       within 24 cycles of the limit raised or the second link UP

The shares follow the weights over the 20,000 cells of the fairness target.

.. list-table:: Shares for weights 1:1:2:4 (``make test``)
   :header-rows: 1

   * - Test
     - ``SOURCE_CAP``
     - 20,000 cells
     - 80,000 cells
   * - ``fi_credit_dwrr_backlog``
     - 352
     - 0.1262, 0.1243, 0.2485, 0.5010
     - 0.1246, 0.1251, 0.2502, 0.5000
   * - ``fi_credit_dwrr_backlog_cap``
     - 264
     - 0.1262, 0.1243, 0.2485, 0.5010
     - 0.1246, 0.1251, 0.2502, 0.5000

Both simulators give these figures. The weight-4 source needs 176 credits of
the pool for its half, and with one 39-cell segment more this fits under the
reset cap. In ``fi_credit_cap_hold`` the weight-4 source holds 234 credits
unsent at the cap of 264, and the three sources that send are granted 0.995
cells a cycle, with shares of 0.2505, 0.2505 and 0.4990 in both simulators.

The bound checker ``ats_fi_credit_sched_chk`` asserts that the pool count
equals the sum of credits outstanding (from its own per-flow model), that the
class counts add up to the pool count, that no count underflows, that every
grant fits the pool, the limits and the cap, that no grant passes a flow that
holds the destination or the granted flow's class, that a grant lands on E or R,
that a weighted grant beyond the deficit lands on E, and the GRANT entry
handshake.

The tests run at ``NUM_FI = 4``, except the ``refresh_full`` tests, which use
``ats_fi_credit_sched_tb_full.f`` and run at ``NUM_FI = 64``.
