Formal proofs of the buffers and the credit pool
================================================

The buffer managers of both chips and the credit scheduler of the FI are
checked by model checking at small sizes. Each proof folder under ``formal/``
holds a harness module that instantiates the unit, drives its inputs freely
within the rules of its ports, keeps ghost state beside it and asserts the
properties below every cycle. The same properties are written as concurrent
assertions in ``dv/checkers/ats_formal_*_chk.sv``, so that they also run in the
unit tests.

Running the proofs
------------------

``make formal`` runs ``formal/run.sh``, which runs the ``run.sh`` of every
proof folder with its build folder ``build/formal/<name>``. Each folder script
runs every task of its ``.sby`` file, prints one line per task with the verdict
and the run time, and exits non-zero on any failure, error or time-out (600 s a
task). The log of each task is ``build/formal/<name>/<task>.log``.

A folder has two kinds of task:

.. list-table::
   :header-rows: 1

   * - Task
     - Passes when
   * - ``bmc``
     - No assertion fails within the stated depth
   * - ``reach_<event>``
     - The engine finds the event within the same depth. The harness is read
       with ``REACH_<EVENT>`` defined, which adds one assertion that the event
       never happens, so the task must fail.

The ``bm`` folder also runs a planted early splice on a copy of its
harness, which must fail (see `Planted early splice`_).

The reach tasks show that the depth reaches the events the properties are
about, so a bounded pass is not empty. A reach task counts only after the
``bmc`` task of its file has passed at the same depth, so its failure can only
come from the added assertion. The ``abc bmc3`` reach tasks write no trace
(``aigsmt none``), because the trace conversion of ``sby`` stopped on some of
them.

Method
------

The harness holds reset for its first cycle and then lets every input take any
value allowed by the port rules, which are written as ``assume`` statements or
as a gate on the valid signal. Two cells are watched: their numbers are held
in registers with an open initial value, so the solver picks them. A cell is
ahead of the other when both sit in one queue in that order, and the later one
must never leave first. Over all choices of the two cells this is the FIFO
order of every queue.

Yosys reads the harness with ``read_slang``, which accepts immediate
assertions only. Note that ``(* anyconst *)`` on a variable is not honoured by
this reader: two such variables could not be made different, which left every
check empty, so watched values are held in registers instead.

The spray proofs (``formal/spray``) are full proofs: the round robin of the
allocator at N = 4, K = 4 and N = 2, K = 8 by property-directed
reachability (``abc pdr``), and the plane-queue bound at N = 4, K = 2 and
N = 8, K = 4 by k-induction at depth 4. Every other proof is bounded.
Property-directed reachability did not close on the VOQ buffer manager in
about ten minutes, nor on the credit and resequencer harnesses (see
`Results`_), and k-induction would need invariants over the linked lists,
the free rings, the flow tables and the resequencer's windows that have not
been written.

VOQ buffer manager
------------------

The harness ``ats_formal_bm`` instantiates ``ats_fi_voq_bm_pool`` and
``ats_fi_voq_bm_queues`` with 8 cells (two per free lane) and two queues
(class 0 and 1 of destination 0). The cell buffer and the splice arbiter are
not included. The harness acts as the packer: a pop extends the open segment
of its port when the link slot of the lane of the cell two places back has
room, the new cell is linked behind that cell in the same cycle, and a splice
hands over the whole open segment, with its first two and last two cells, to
either queue, at the earliest two cycles after the port's last link as in
the packer. The segment that leaves is built from the open cells and the
cell popped in the same cycle, which the packer's rule keeps empty and the
planted early splice below fills. The scheduler dequeues only cells that a
segment notice has announced. The spray frees only cells that a dequeue has
returned.

Every cell has one ghost owner: a pool, the packer, a queue or a read in
flight.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
   * - A pop takes a free cell
     - ``a_pop_owned`` (unlabelled in the loop)
   * - Each free lane's count equals its free cells once initialized
     - ``a_pool_count`` (unlabelled in the loop)
   * - A dequeue returns a queued cell of the named queue
     - ``a_rsp_owned``, ``a_rsp_queue``
   * - A dequeue never passes an older cell of its queue
     - ``a_rsp_order``
   * - Segment start and end marks match the spliced segment
     - ``a_rsp_start``, ``a_rsp_end``
   * - Every link inside a spliced segment was given a cycle before the
       splice or earlier
     - ``a_splice_linked``
   * - A next-cell read finds its link in the table, neither written in the
       same cycle nor still in a port's slot
     - ``a_no_relink``, ``a_link_landed``

In simulation, ``a_splice_chain`` of ``ats_formal_bm_chk`` walks each
spliced segment through the links given before its splice cycle, which
holds ``a_splice_linked``, and the links checker holds ``a_no_relink`` and
``a_link_landed`` under the same names.

The last two rows are the read timing of the next-cell table that the links
module relies on. A link waits at most four cycles in its slot, and with a
splice one cycle after the last link the first read comes five cycles after
it. The packer's two cycles leave one cycle of margin, so a
splice one cycle early is not a fault.

The proof runs to a depth of 14 cycles, and ``bmc`` proves every assertion
to that depth (see `Results`_). ``reach_prefetch`` aims at a dequeue that
takes its head from the prefetched pointers: three dequeues of one three-cell segment in
consecutive cycles, the third taking its head straight from the first
one's next-cell link. It is not reached within 14 cycles, so the depth
that reaches it is not known yet. ``reach_refill`` (a freed cell back
in its pool) and ``reach_order`` (the second watched cell dequeued after the
first) are reached on the sub-lists in frame 12, inside the depth. The
harness was reduced from 16 to 8 cells, at which the thirteen cycles took
under a minute, and its open segments were widened to hold every cell, where
they had held only as many cells as a free lane.

Planted early splice
~~~~~~~~~~~~~~~~~~~~

After its tasks, ``formal/bm/run.sh`` writes a copy of the harness into the
build folder with one line changed, so that a segment may leave with the
cell popped in its own cycle. That is a deliberate test bug, a splice two
cycles earlier than the packer allows, which gives the segment's last link
in the cycle of its splice. The copy is run with the ``bmc`` engine and
depth, without a trace, and the check passes only if exactly one line
changed, ``bmc`` passed first, and the failed output, named from the
model's witness map, is one of the three link properties. It fails
``a_splice_linked`` in frame 7, in 16 to 22 s.

The early splice is a fault only when the link then waits the full four
cycles in its slot, and the dequeue that reads it comes four cycles after
the splice, so ``a_no_relink`` and ``a_link_landed`` fail no earlier than
about frame 12. Runs of the copy without ``a_splice_linked`` passed
frames 0 to 12 (in 1,140 s and, in a second run, 268 s), and the second
run's frame 13 was still undecided after about 2,300 s, when it was stopped
(``abc bmc3``, loaded machine). The consequence is therefore not shown
within the proof's depth, and the plant is caught at the splice instead.

PE shared buffer
----------------

The harness ``ats_formal_pe_buffer`` instantiates ``ats_pe_buffer`` with two
links and 128 cells, the smallest size the allocator accepts (two groups of 64
rows). The frame is driven as the frame timer drives it, 32 data slots and the
control slot. Cells are routed to existing links only, the CRC verdict of
every cell is free, and the scheduler picks only queues that show ready. The
cell data is not observed, so synthesis removes the slice RAMs from the model.

The proof covers unicast cells only. Every cell start is unicast and carries
a row, ``ingress_buffer_mcast_open`` is held low and the group table never
takes a lookup, so no segment opens. Reference counts above one, segment hold,
replication and the release of a segment that no output takes are not
covered by the proof and are left to simulation, where
``ats_formal_pe_buffer_chk`` checks them (see `Assertions in simulation`_).
A multicast read needs a segment opened, looked up in the group table and
replicated before its first grant, later than the unicast grant at step 14.
The proof has not been extended to multicast, and that extension is open.

The write, read and release events are taken inside the unit (the allocator
grant, the read arbiter grant, the group free and the release of a bad
cell's row). Every row has one ghost owner: free, a queue or a read. A row is
owned by its queue from the write start, so a bad cell's row goes from its
queue back to free without a read.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
   * - A write takes a free row
     - ``a_write_free``
   * - A read takes a queued row of a queue of its output
     - unlabelled, in the output loop
   * - A read never passes an older row of its queue
     - unlabelled, in the output loop
   * - A unicast read frees its row two cycles after its grant
     - unlabelled, in the output loop
   * - A row is freed only after its read or as a bad cell's row, and each
       group's free count equals its free rows
     - unlabelled, in the group loop

A read grant starts slice 0 of its group in the next cycle, where the row's
read count is compared with the copies less one, and the freed row is handed
to the free ring one cycle after that. A unicast read holds the last
reference, so its row is freed exactly two cycles after the grant.

A cell is linked eight cycles after its write starts and granted its read
four cycles after that, one of them for the output to find the cell of its
pick, so the first grant comes at step 14 and the first release at step 16.
An assertion in a clocked block is reported one step after the cycle it
checks, so the release of a watched row shows in frame 17
(``reach_release``). Both tasks run ``abc bmc3`` to a depth of 22 cycles,
frames 0 to 21, so the release assertions are checked on that release and
on the frames after it. ``formal/run.sh`` fails before any proof runs when
a reach task's depth differs from its ``bmc`` task's, and a change that
moves a reach target past the depth fails its reach task.
The order assertion is
not exercised, because the second read of one queue lies beyond the depth,
and row reuse (a freed row goes to the end of its group's free ring, behind
63 others) lies far beyond it. Both are checked in simulation only.

Before the verdict input was driven by the harness, it was left unconnected
and taken as free by the solver, and the release of a bad cell's row then
failed the free count check at step 12. The earlier depth of 10 was too short
to show it, and also too short for any release since the write pipeline was
rebuilt.

When the freed row was moved one cycle later to shorten the free path, the
release assertion still expected the free in the cycle after the grant, and
the proof at depth 16 failed on it at step 15. In the trace, output 0 was
granted a row of group 0 at step 13 and the group freed it at step 15, one
cycle after the old assertion expected it. The unit frees the row at the
cycle that the PE chapter gives, so the assertion and the depth were moved,
not the design.

Credit scheduler
----------------

The harness ``ats_formal_credit`` instantiates ``ats_fi_credit_sched`` with two
source FIs (16 flows), the smallest size that elaborates. The configuration is
any constant value. Entries, credit ends, flush commands, table commands and
the GRANT ready are free.

The ghost count of each flow rises by every grant decision and falls by every
return and every credit end taken at the port. A flush sets it to zero. Three
rules stand for the sources and the egress: a credit end names a flow with
credit outstanding, a return is never larger than the credit outstanding, and
no credit end arrives for the flow in the cycle of its flush. The return rule
is stated on the amount that the entry path derives from a STATUS entry,
because the STATUS body holds a running total rather than an amount.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
   * - The pool count never falls below the credits outstanding
     - ``a_pool_floor``
   * - Six cycles after the last end, return or flush the pool count equals
       the credits outstanding
     - ``a_pool_exact``
   * - The pool count stays within ``CREDIT_POOL``
     - ``a_pool_limit``
   * - The class counts add up to the pool count
     - ``a_class_sum``

The initialization sweep takes 16 cycles at this size, so the first grant
comes late in the 26 cycles of the proof (``reach_grant``). A credit end or a
return for a granted credit lies beyond this depth, so the proof checks only
that grants and flushes move the pool by exactly their amount, and
``a_pool_exact`` after a credit end is checked in simulation only.

Resequencer
-----------

The harness ``ats_formal_reseq`` instantiates ``ats_fi_reseq`` with one
source FI (eight flows), four planes (two enabled) and 64 egress cells, with a
loss timeout of 2. These are the smallest sizes the unit accepts, and they
bring the initialization sweep and the sweep period down to eight cycles. The
package fixes the sequence width at 12 bits. Two flows (classes 0 and 1) send
numbered cells onto two planes. Each plane is a two-entry FIFO that hands its
oldest cell to the egress or loses it, at most one cell in eight cycles as a
plane link carries it, and a source may discard a number with a discard note.
The egress writes at most one cell a cycle into one of eight free cell
numbers. Multicast, plane failure, flushes and late reports are left out.

The ghost expected number of each flow moves on every release and every loss
declaration at the release engine. A release or declaration must carry exactly
this number (``a_pop_order``, ``a_skip_order``), so no number is reordered,
repeated, or both released and declared lost. A declaration must lie below the
last report (``a_skip_reported``), and a dropped cell must lie behind its flow
(``a_stale_behind``). At the port, released numbers rise, with a step of one
unless the gap flag is set (``a_release_rise``, ``a_release_step``). The
progress assertion bounds the wait for a number, while a later cell is held
and the report is past it, by the loss timeout plus two sweep periods plus 16
cycles, 34 cycles at this size. Cycles in which the output or loss FIFO holds
the engine back are not counted.

The proof is bounded at 24 cycles with ``abc bmc3``. Initialization takes 9
of them, and within the depth the engine releases a cell (``reach_release``,
frame 19), declares a loss (``reach_loss``, frame 18) and lets a flow wait for
ten cycles (``reach_wait``, frame 21). A wait can pass the bound of 34 cycles
only beyond the depth, so the proof does not cover the progress assertion.
A deeper run is not practical: in a run at depth 56 the solver reached
frame 23 after 90 s and frame 24 after 207 s, and the time per frame kept
doubling.

The progress assertion is therefore run in simulation. The testbench
``ats_formal_reseq_tb`` drives every choice of the harness at random for 4,000
cycles with all the harness assertions and the bound checkers in force
(``fi_reseq_harness_random``, ``fi_reseq_harness_random2``). The longest wait
seen was 31 of the 34 cycles. The same properties are also held as concurrent
SVA in ``ats_formal_reseq_chk``, which runs in every resequencer unit test.

Credit scheduler trees
----------------------

Two timing fixes of the credit scheduler replace a plain subtract or add by a
tree, and ``formal/credit_trees`` proves each tree equal to the plain form.
A checker is bound into the unit itself, so the proof reads the tree as the
unit builds it rather than a copy.

.. list-table::
   :header-rows: 1

   * - Task
     - Unit
     - Claim
   * - ``compare_tree``
     - ``ats_fi_credit_sched_entry``, two FIs
     - Each of the eight outputs of ``ahead_tree`` (request total, segment
       end, return total and sequence number, against the RAM data and
       against the last write) equals ``count_ahead`` or ``seq_after`` of the
       same operands
   * - ``prefix_adder``
     - ``ats_fi_credit_sched_room``, two planes
     - The decided class room equals the selected class base plus the room
       change, and the pool and total rooms equal their bases plus the room
       change of the cycle before

The operands come from registers, RAM outputs and ports that the checker
leaves free, so the proofs cover every operand that the unit can present to
its trees. The room change is a negated request or segment-end amount or a
release amount, so the prefix adder is proved for those changes, not for
every pair of ``ROOM_WIDTH``-bit values. Both tasks are full proofs by
``abc pdr``. A copy of the unit with one term of each tree altered (the
equal flag of the wrong half in the compare tree, a generate bit in place of
a propagate bit in the adder) failed both tasks.

Results
-------

Each folder was run by its own script, one folder after the other, on the
build machine while other jobs kept a load of 30 to 38 on its eight cores,
with ``FORMAL_TIMEOUT`` raised to 1,800 s. The times are wall-clock times of
that run and vary by a factor of two or more with the load.

.. list-table:: Proof results, one run of every folder
   :header-rows: 1

   * - Folder
     - Task
     - Mode and engine
     - Depth
     - Result
     - Time
   * - ``spray``
     - ``rr_4x4``, ``rr_2x8``
     - prove, abc pdr
     - full
     - pass
     - 379 s for the four
   * - ``spray``
     - ``bound_4x2``, ``bound_8x4``
     - prove, smtbmc yices
     - induction at 4
     - pass
     -
   * - ``bm``
     - ``bmc``
     - bmc, abc bmc3
     - 14
     - pass
     - 527 s
   * - ``bm``
     - ``reach_refill``
     - bmc, abc bmc3
     - 14
     - reached, frame 12
     - 18 s
   * - ``bm``
     - ``reach_order``
     - bmc, abc bmc3
     - 14
     - reached, frame 12
     - 21 s
   * - ``bm``
     - ``reach_prefetch``
     - bmc, abc bmc3
     - 14
     - not reached, known
     - 336 s
   * - ``bm``
     - planted early splice
     - bmc, abc bmc3
     - 14
     - caught, frame 7
     - 16 s
   * - ``pe_buffer``
     - ``bmc``
     - bmc, abc bmc3
     - 22
     - pass
     - 73 s
   * - ``pe_buffer``
     - ``reach_release``
     - bmc, abc bmc3
     - 22
     - reached, frame 17
     - 49 s
   * - ``credit``
     - ``bmc``
     - bmc, abc bmc3
     - 26
     - pass
     - 124 s
   * - ``credit``
     - ``reach_grant``
     - bmc, abc bmc3
     - 26
     - reached
     - 159 s

   * - ``credit_trees``
     - ``compare_tree``
     - ``abc pdr``
     - full
     - pass
     - 5 s
   * - ``credit_trees``
     - ``prefix_adder``
     - ``abc pdr``
     - full
     - pass
     - 11 s

   * - ``reseq``
     - ``bmc``
     - bmc, abc bmc3
     - 24
     - pass
     - 220 s
   * - ``reseq``
     - ``reach_release``
     - bmc, abc bmc3
     - 24
     - reached
     - 91 s
   * - ``reseq``
     - ``reach_loss``
     - bmc, abc bmc3
     - 24
     - reached
     - 123 s
   * - ``reseq``
     - ``reach_wait``
     - bmc, abc bmc3
     - 24
     - reached
     - 252 s

The ``pe_buffer`` rows are from a later run of that folder alone, at a
depth of 22, by ``formal/pe_buffer/run.sh`` on a machine running four other
simulation jobs. In the
run of every folder, at a depth of 17, the folders took 379 s
(``spray``), 918 s (``bm``), 340 s (``pe_buffer``), 284 s (``credit``) and
686 s (``reseq``), 2,607 s in all on one core at a time, so at this load the proofs take over the 30 minutes
of one core that CI allows them. This run was not a whole ``make formal``,
but the longest task, the ``bm`` proof at 527 s, stayed inside the 600 s
that ``make formal`` gives a task.

No property has failed on the design. Three attempts at unbounded proofs
did not close. ``abc pdr`` was undecided after 1,200 s on the credit
scheduler harness and after 1,200 s on the resequencer harness, both in
prove mode with their ``bmc`` assertions. k-induction of the
credit room alone, with the class counts summed to the pool count and the
registered class releases summed to the pool release as its strengthening
assertion, was undecided after 600 s in yices, bitwuzla and ``abc pdr``.

Assertions in simulation
------------------------

The checkers are bound to the units by ``dv/checkers/ats_formal_binds.sv``.
Unlike the proofs they keep whole queues, so the order check compares every
dequeue with the exact head, and the VOQ checker walks each spliced segment
through the links the packer wrote.

.. list-table::
   :header-rows: 1

   * - Checker
     - Unit
     - Extra checks beyond the proof
   * - ``ats_formal_bm_chk``
     - ``ats_fi_voq_bm``
     - A spliced segment is a chain of cells held by the packer that ends at
       its tail
   * - ``ats_formal_pe_buffer_chk``
     - ``ats_pe_buffer``
     - Multicast rows: each output reads a row at most once, every read
       carries the same copies, the read of the last copy frees the row two
       cycles after its grant, and a freed row has had exactly its copies
       read. A released row (a bad cell, or a segment that no output takes)
       is unread.
   * - ``ats_formal_credit_chk``
     - ``ats_fi_credit_sched``
     - None
   * - ``ats_formal_reseq_chk``
     - ``ats_fi_reseq``
     - Unicast cells of a flow leave in sequence, with a gap only where the
       gap flag is set, and the step is never behind. No cell is released
       twice, and the egress names a cell again only after its release.

Each checker was run in the unit test of its unit, compiled in a build folder
of its own with the unit test's file list, these checkers and the bind file.
Each was also run once on a copy of the unit with a deliberate test bug (a
mutant, applied to a copy and never to the product) to show that it fires.

.. list-table::
   :header-rows: 1

   * - Unit test
     - Result with the checkers
     - Deliberate test bug in a copy
     - Checker that fired
   * - ``pe_buffer_4`` and ``pe_buffer_16``
     - pass
     - A multicast read adds two references to its row, so a row of two
       copies is never freed
     - ``a_read_release``
   * - VOQ buffer manager, random
     - pass
     - The pool drops freed cell 5
     - ``a_pool_count``
   * - Credit scheduler, random and flush
     - pass
     - Credit ends of flow 1 are never released
     - ``a_pool_exact``
   * - Resequencer, loss, wrap and all tests
     - pass
     - Gap flag always clear
     - ``a_release_order`` (in the loss test)

All four checkers also pass ``verilator --lint-only -Wall`` with their unit
and the project's waiver files.

The PE buffer checker follows every row from the write that takes it. A
good unicast cell joins the ghost queue of its output and class at the
cycle it is linked, and its read must be that queue's head. A multicast row
is counted per output and per read until the group frees it. The checker
runs in ``pe_buffer_4`` and ``pe_buffer_16``, whose file lists add it and
the bind file. Both pass in Verilator, and ``pe_buffer_4`` also passes in
the four-state simulator. With the checker, ``pe_buffer_16`` ran for 127 s
(89 s of processor time) on the loaded build machine, where the run times
of the tests list 23 s without it. The deliberate test bug in the
table above was run on a copy of the tree with ``pe_buffer_4``. The group
checker stops the run first (``a_read_referenced``). With Verilator's
error limit raised, 88 of the first 200 failed assertions were
``a_read_release`` on outputs 0 to 2.

The delivery bound of the resequencer is asserted by ``a_progress`` in
``ats_formal_reseq_chk``. In ``fi_reseq_all_wide`` the longest wait was 697
cycles against a bound of 744.
