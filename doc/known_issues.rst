Known issues
============

This list holds every test that fails and is kept as a known issue, every
target not yet met or measured, every feature not yet built, and every
weakness found by a probe or by reasoning. Each has one line and its reason.
A release has none of the data corruption or hang items below.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason or state
   * - ``make pnr``
     - Wired unit by unit at the layout size set. It lays out, times at
       both corners and proves equal to their RTL eight units: the FI
       entry transmitter and receiver, session and spray, the link, and
       the PE output scheduler, entry switch and CSR
       (``doc/design/timing.rst``). The credit scheduler does not route:
       3,111 violations were left after five router passes, 2,770 of them
       M4 spacing at the pins of its ``fakeregfile_128x64`` macros, whose
       power stripes start 24 nm behind the pins where ASAP7 asks 72 nm
       from wide metal. The FI CSR holds the same macros and ends with 11
       router DRC violations, so the macro placement, which closes most
       pin faces of the credit scheduler within 10 to 14 um, is the other
       suspect. Neither unit is fixed, and the 11 violations of the FI
       CSR have not been traced. The packer, VOQ buffer manager, VOQ
       scheduler, resequencer, egress, PE buffer and PE ingress, and both whole
       chips, have not been laid out, so ``make pnr`` with its default
       list fails. Its gate-level step runs a unit test of the link on
       the link's netlist, not a top-level test.
   * - Coverage figures
     - ``make ci`` leaves coverage out by default, because a clean-clone
       run with coverage on every Verilator build but the fabric's took over
       an hour for less than half of its tests (see CI run time). ``make coverage``
       and ``make ci CI_COVERAGE=1`` measure it. The one clean-clone run with
       coverage on gave every unit 90% or more of its lines and branches
       over the unit and PE top tests (all units 99.5% of lines, 98.7% of
       branches; the lowest, the spray, 97.6% and 94.8%), but the fabric
       tests are not counted and the FI top level is not measured, and
       three tests that failed in that run left no data. The coverage
       step fails only when the figures cannot be read, until
       ``COVERAGE_REQUIRED`` is set. Measured so far:
       the CSR tests alone (95.2% of lines and 89.7% of branches in
       ``ats_csr``). The cover points of the fabric tests table have no
       cover statements, so the database does not count them.
   * - Fabric coverage
     - The hierarchical fabric build with coverage passed
       ``fabric_one_packet`` and then crashed with a segmentation fault
       while it wrote the coverage file, so the fabric testbench is built
       without coverage and its tests add nothing to the figures. The FI
       top level, which only the fabric testbench reads, has no figure.
       Not yet traced further than the coverage write.
   * - CI run time
     - ``make ci`` has not been timed as a whole. The estimate from single
       builds and runs (``doc/verification.rst``, Run time) is about 36
       minutes on eight cores and two hours and twenty minutes on two, over the
       limits of 30 and 120 minutes, with processor times measured on a
       loaded machine. A clean-clone ``.ci/run`` with coverage on, on eight
       cores that it shared with a mutant run of three jobs, finished lint
       in 232 s and had run 130 of the 298 tests of its test step after 63
       minutes, most of them spent on the first builds, so the whole run is
       well over half an hour on eight cores and over the limit on two.
       Coverage is now left out of ``make ci`` by default for that reason.

Failing tests kept as known issues
----------------------------------

Each is listed in its ``tests.txt`` with the same reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``fi_voq_sched_refresh_full_three``
     - At three addressed entries per control beat, the refresh takes most
       of the scheduler's entry slots, and a changed request waited 2,758
       cycles in the four-state simulator against a bound of ``REFRESH`` / 2.
   * - ``fi_credit_dwrr_backlog_cap``
     - A source held by its own ``SOURCE_CAP`` is passed over, and no round
       waits for it. The weight-4 source holds at most 156 credits of 39-cell
       segments under the reset cap of 176, and its share follows the credits
       it holds: 0.3860 to 0.3899 of the cells over 20,000 and 80,000 cells
       in the two simulators, against 0.5. The other three share the rest by
       their weights.
   * - ``fabric_mcast_session_link_down``
     - The elastic buffer no longer overflows, but at seed 1 the scoreboard
       finds ten unicast packets from FIs 0, 2 and 3 to FIs 0 and 3 lost.
       Their hosts sent them 2,400 to 6,400 cycles after FI 1's link to
       plane 0 came back from 3,000 cycles down, and no fault touched
       them. PE 2 refused 34 unicast cells at its dynamic thresholds
       (``OUT_REFUSED`` of outputs 0, 1 and 3), and per class these equal
       the cells that FIs 0 and 3 declared lost (class field 4), read over
       the register port at the end of the run. Why PE 2's unicast queues
       reached their thresholds is not yet traced.
   * - ``fabric_mcast_session_fi_reset``
     - Run by hand at 400,000 cycles (seed 1), all 54 copies sent at
       ``MCAST_CAP`` 127 after recovery arrived and no PE dropped a segment
       without allowance, but the scoreboard found 58 copies of FI 1's
       first multicast packets lost outside the loss window. They were
       finished more than the window lead (4,000 cycles) before the reset
       and were most likely still queued in FI 1, whose reset discards
       them, which the window rule does not allow. Not yet traced.
   * - ``fabric_mcast_session_pe_reset``
     - The first run at seed 1 stopped at the cycle watchdog of 200,000
       cycles, before its final check, while the 77-cell segments at
       ``MCAST_CAP`` 127 were still arriving (41 of 54 copies after 25,000
       cycles). Multicast sent after recovery did arrive (27 copies). The
       list now gives 400,000 cycles, and the run has not been repeated.
   * - ``fi_voq_bm_linkslot``
     - Every cell it reads checks, but the case it must reach, a next-cell
       link read one cycle after the link lands, came once at seed 1 in a
       plain build and not at all in the coverage build of a clean-clone CI
       run (closest two cycles), whose random initial state differs. The
       stimulus does not reach the case reliably.
   * - ``fi_voq_bm_full_linkslot``
     - At 32,768 cells no next-cell link is read one cycle after it lands
       (the closest read came three cycles after), so that case is reached
       only by ``fi_voq_bm_linkslot`` at 1,024 cells.
   * - ``pe_top_unicast_all_64``, ``pe_top_mcast_64``,
       ``pe_top_link_down_64``
     - Not yet run: the Verilator build of the PE top at 64 links has not
       been completed.

Targets
-------

Each figure was measured by ``make long`` (``dv/fabric/long_tests.list``) at
seed 1 in Verilator, with sources that offer on a fixed schedule and sinks
that count every transfer.

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - Target
     - Requirement
     - Result
   * - Throughput
     - at least 97% of offered traffic
     - Missed: ``fabric_throughput`` at eight planes, every port at 86.8%
       of its rate with packets of 64 to 9,216 bytes to random
       destinations, delivered 78,885,377 of 88,288,310 offered bytes
       (0.8935). Every packet arrived in the end. The cause found is the
       destination's limits: ``TOTAL_LIMIT`` and ``CLASS_LIMIT`` (512
       cells) count credit outstanding and unicast cells queued in the
       egress buffer together, so destinations stop granting while about
       200 of 352 credits are out. A 20,000-cycle probe gave 0.9099 at
       the reset limits and 0.9849 with both limits at 2,048. The egress
       now holds 4,096 cells and both limits reset to 2,048 (review case
       L3-2), and the throughput run has not been repeated since. The 1,500-byte run gave 0.9762 and the 64-byte run
       0.6475 (hosts sending back to back), both measured with a VOQ
       scheduler change that was withdrawn, so neither is a figure of the
       present RTL.
   * - Fairness
     - each share within 2% of its weight
     - Met: ``fabric_fairness`` shares 0.1252, 0.1247, 0.2494 and 0.5007
       against 0.125, 0.125, 0.25 and 0.5 over 20,000 cells (4,803,712
       bytes), counted from cycle 72,542, where the third 4,000-cell block
       matched the one before within 0.01. The blocks before it gave the
       weight-2 source 0.2290 to 0.2353. This was measured on the credit
       scheduler before a flow held by a limit stopped holding the round
       (review case L3-1), and has not been repeated on the present one,
       whose weight-4 source the reset ``SOURCE_CAP`` may hold below its
       share (see the capped source share weakness).
   * - Isolation
     - 99% of throughput and 1.2 times the latency
     - Missed: with a 4:1 hotspot into one host port in a class of its
       own and hosts that honour the stop vector after 32 cycles, the
       worst other flow kept 0.9693 of its offered bytes (0.9986 without
       the hotspot), and the 99th-percentile latency from offer rose from
       1,872 to 6,985 cycles, 3.7 times. These were measured with the
       withdrawn VOQ scheduler change. The cause found is the credit
       scheduler: a hotspot flow that waits for total or class room holds
       every weighted class of that destination, so packets to the hot FI
       in other classes waited 7,848 cycles at the 99th percentile
       against 1,586. A flow here is one source host port, all classes
       together. In the main case (``fabric_isolation_mixed``, eight
       planes, the hot FI fed fourfold by host ports that also send to the
       other FIs) the 99th-percentile latency of the other flows went from
       1,773 to 1,962 cycles (1.11 times, met), the hot FI passed 0.2500 of
       its offered bytes, and the worst other flow passed 0.9590 of its
       offered bytes against 0.9598 for the same flow without the hotspot.
       That check is therefore not decided by the run (see the
       weaknesses).


Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Timing
     - ``ats_fi_egress`` at 4,096 cells misses 450 MHz by 126.0 ps in
       ``make synth``, in the release engine's link read loop: the node
       RAM's read data through the bank choice and the refill pick to the
       link read address (the layout estimate meets by 11 ps). ``ats_pe_top`` at 16 links met 450
       MHz by 12.6 ps (the layout estimate by 10 ps) once the class
       statistics' drain choice was registered, measured before the
       multicast allowance on demand, the one-cycle replication and the
       fair read lanes, and it has not been synthesized whole since. The write groups at 32 and
       64 links are now chosen ahead, and the PE top with that change has
       not been synthesized to the end at 32 or 64 links: a flat run at 32
       links was stopped at 7.0 GB after 47 minutes, and a run with its
       repeated units kept had not finished, on a machine loaded far
       beyond its cores. The allocator alone at 64 links misses by
       102.5 ps in its candidate search over 64 groups; a search over the
       16 groups after the pointer reached -5.4 ps but failed
       ``pe_buffer_32`` and was withdrawn. Cells, registers and area by
       unit at 16 and 64 links have not been measured. ``ats_fi_voq_bm`` at 32,768
       cells misses by 509.3 ps (best of three runs), from the cell
       buffer's plane pair select through a column's bank arbitration into
       the row decode of a bank, which at 4,096 rows spans sixteen macros.
       Its layout estimate meets by 8 ps.
   * - Buffer manager proof depth
     - The ``bm`` proof holds to a depth of 14, but ``reach_prefetch`` is
       not reached there, so no depth yet reaches a dequeue from the
       prefetched pointers. The reach tasks of the pools and of queue order
       have not been run on the sub-lists.
   * - Small layout margins
     - The layout estimate of ``make synth`` meets the clock by only 5 ps
       in the VOQ buffer manager at 1,024 cells and 3 ps in the
       resequencer alone, and by 17 ps in the VOQ scheduler at 1,024
       cells.
   * - Close marker behind a full-rate link
     - The PE input sends a segment's close marker only in a phase slot
       that no stored cell takes, and drops a first cell as a cut while
       the marker waits. A peer that went on sending a cell in every phase
       slot after its session ended would therefore hold the marker back
       and lose its next segment. An FI sends no cell while its link is
       not UP, so this needs a peer that breaks the link rules, and
       ``pe_input`` drives one only to show that no cell is lost.
   * - Cell refused at beat 0
     - A cell whose link leaves UP between its read start and beat 0 is
       released without a discard entry, so its destination recovers it by
       the loss timeout.
   * - Link error window
     - The CRC error window is kept in nine buckets of ``ceil(W/8)`` cycles,
       so a link can also go down on errors spread over up to
       ``9 * ceil(W/8)`` cycles.
   * - Cut cell at a link receiver
     - A cell whose start cuts the previous cell short is lost with it.
   * - Free cell reserve
     - The packer admits a packet only while 176 free cells (four ports of
       44) are left, or its port's own spares cover 44. That is 0.5% of the
       32,768-cell buffer, but 17% of the 1,024-cell buffer of the layout
       size set and the unit tests, which those builds cannot use.
   * - Segment after a flush
     - A flush keeps the rest of a segment whose first cells were sent. It
       is sent in the next session and discarded at the destination,
       because the VOQ buffer has one release port, used by the plane links.
   * - Request window after a flush
     - The first request after a flush can pass ``REQUEST_WINDOW`` by up to
       the credit balance the flow held. Every step still fits the window.
   * - Session handshake answers
     - An UP session answers a session entry with ``ACK`` only during its
       settle time, so a peer that misses every answer in that time waits
       for its own refresh. A flush also marks a VOQ that never carried
       traffic as used, so it joins the refresh.
   * - Egress flush end
     - A flush ends only when no multicast segment of the source is open,
       which waits for a cycle without a multicast cell. A discard number
       outside the window is counted as an entry drop, and one such count is
       lost when four wait at once.
   * - Multicast cut notes
     - A named segment that waits for a number before the cut is broken
       after ``MCAST_TIMEOUT`` / 8 idle cycles, so whole packets are lost
       if the PE output holds the rest longer. A segment open at a member
       whose own link leaves UP is not named and waits for
       ``MCAST_TIMEOUT``. No spray unit test fails a link inside a multicast
       segment, so the sending of cut notes is exercised by the fabric
       test alone.
   * - Resequencer release engine
     - ``ats_fi_reseq_release.sv`` holds 767 lines, 611 of them code, after
       the expected numbers, the load stage and the write-back were split
       off. The active flow and the loaded flow queue share the flow state
       type, whose width follows ``NUM_PLANES``, and are still one module.
   * - Credit scheduler grant module
     - ``ats_fi_credit_sched_grant.sv`` holds about 690 lines of logic, past
       the 600 at which a module is split. The holds on shared room are the
       part to move out.
   * - Capped source share
     - A weighted source held by its own ``SOURCE_CAP`` is passed over, so
       its share of the egress follows the credits its cap lets it hold, not
       its weight. At the reset ``SOURCE_CAP`` of 176 (half the pool) a
       weight-4 source among weights 1:1:2:4 with 39-cell segments holds at
       most 156 credits and receives about 0.39 of the cells instead of 0.5
       (``fi_credit_dwrr_backlog_cap``). The fabric fairness run has not been
       repeated on this design. By the same reasoning its weight-4 source
       will fall short wherever the reset cap holds it.
   * - PE replication order
     - Segments of one write lane leave the store in the order their first
       cells committed, so a long segment still arriving holds back the
       shorter segments of the other inputs of its lane until it closes
       (about 1,000 cycles for 127 cells).
   * - PE multicast queue depth
     - Each output and class holds eight multicast entries, which also
       count as its threshold, so with short segments a member is refused
       below the cells that ``ALPHA`` would give it.
   * - PE segments with no stored cell
     - A segment whose every cell fails its CRC check keeps its place in
       the replication store after it returns its allowance, until
       replication reaches it. Links that corrupt every cell of many
       single-cell segments could fill a lane's store and have admitted
       segments dropped for room (by reasoning, not tested).
   * - ``MCAST_CAP`` upper limit
     - The replication store holds ``PE_CELLS`` / 2 segments per lane, and
       the allowance does not clamp a larger ``MCAST_CAP``. The
       specification forbids the larger value, and nothing enforces it.
   * - Multicast grants
     - A grant covers whole segments only because every FI keeps its wanted
       count within 127 cells of its ALLOW total. The PE does not check
       this, so an FI that asks further ahead can be given part of a
       segment, and such parts held by several links could fill the pool
       while each link waits for the rest (by reasoning, not tested). A
       registration that an FI gives up, because the plane map moved its
       segment, is reported as sent only after the multicast segments queued
       on its plane have been read, so its allowance stays out while
       multicast keeps that plane queue busy.
   * - Pause in every beat
     - While a class is paused, an FI's PAUSE entry takes one position of
       every control-slot beat on every plane, so those beats carry three
       addressed entries, the case in which ``fi_voq_sched_refresh_full_three``
       misses its bound.
   * - Allowance timing
     - ``make synth`` of the units alone (``SYNTH_BUILDS`` set to the unit)
       meets 450 MHz with grants on demand: ``ats_pe_mcast_allow`` at 64
       links by 76.8 ps, but by only 3 ps in the layout estimate, and
       ``ats_fi_spray`` at 64 FIs and eight planes by 41.8 ps, 10 ps in the
       layout estimate. ``ats_fi_top`` and ``ats_pe_top`` have not been
       synthesized with the change.
   * - Allowance change not fully run
     - With multicast allowance on demand, the 16-link PE top and PE core
       tests (``pe_top_*_16``, ``pe_core_16``) have not been run, the 4-link
       ones ran in the four-state simulator only, ``fi_voq_sched_*`` has not
       been run again, the mutant rows of the link, spray, VOQ scheduler
       and PE ingress have not been run again, and of the fabric's
       multicast tests only ``fabric_mcast`` had run (Verilator) when this
       list was written.
   * - ``pe_buffer_64`` in Verilator
     - Listed for the four-state simulator only. Its Verilator build had
       compiled 25 of the model's 148 files after 22 minutes on a
       machine loaded far beyond its cores, and was not completed, so its
       build time is not known.
   * - PE full-buffer drop at 32 and 64 links
     - At 32 and 64 links the write groups are chosen ``S + 1`` cycles
       ahead (``S`` read stages), so a unicast cell near a full buffer can
       be dropped while a row is free that was promised to another cycle or
       freed in the last ``S + 2`` cycles. The PE chapter's drop rule names
       only groups taken by a read or a lower input in the start cycle, as
       the start-cycle choice kept up to 16 links does. The two are to be
       aligned.
   * - Specification gaps
     - The credit chapter's double-restart case sets ``QUIET_TIME`` from
       a transit bound of the link models, which the specification does
       not give, so the fabric test takes 1,150 cycles. The credit
       chapter blocks a flow once a cell ahead of the expected one has
       arrived, while the egress chapter declares a timeout loss only
       with cells behind the missing one present, so the blocked-timer
       case needs a cell behind the held one
       (``fabric_cex_block_timer``). The two chapters are to be aligned.
   * - PE top testbench
     - Route table writes are tested only with no traffic in flight, no test
       resets a PE under traffic, and the allowance taken back at link down
       is tested in the allowance unit test (``pe_mcast``) only.
   * - Isolation throughput estimate
     - ``fabric_isolation_mixed`` divides the bytes a flow of one source
       port to one FI passed in its 30,000-cycle window by the bytes it
       offered in the window. The packets offered in the last and first
       latency's worth of cycles move that ratio by about 4%, so even the
       run without the hotspot gives 0.9598 for one flow, and the 99%
       check fails on noise. Both runs offer the same packets at the same
       cycles, so the bytes the flow passed in the same window without the
       hotspot (0.9598 here against 0.9590) would take the window's edges
       out, as would a much longer window.
   * - Fabric host model
     - A host sends one idle cycle after every packet unless
       ``+back_to_back=1`` is given, which caps 64-byte packets at about
       half the port rate. Only the 64-byte throughput run sets it.
   * - Proofs
     - Every proof is bounded, and none is a full proof by induction. The
       resequencer proof is bounded at 24 cycles at one FI: it reaches a
       release, a loss and a wait, but not the 34-cycle progress bound,
       which is checked in simulation only (``fi_reseq_harness_random``).
       The PE buffer proof is bounded at 17 cycles, covers unicast cells
       only, and does not reach a second read of one queue or the reuse
       of a freed row. Its simulation checker
       (``ats_formal_pe_buffer_chk``) has not been brought up to date for
       multicast and fires on ``pe_buffer_4``, so no CI test runs it. The
       PE buffer proof has not been run since the replication store moved
       into RAMs, whose files its script now reads. A
       planted early splice is not caught by the buffer manager proof at
       its depth of 13 (``doc/design/formal.rst``).
   * - Mutants
     - Every row runs in CI. The rows of the PE buffer (28, 29) run on
       ``pe_buffer_4`` and ``pe_buffer_16``, and both are killed by
       ``pe_buffer_4``. Rows 1, 2 and 30, of the link's control path and
       the PE output scheduler, were dropped with their lines, and rows 33
       to 36 were drawn in their place. Row 33 of the output scheduler
       survives ``pe_out_sched`` and ``pe_core_4``, because no test holds
       the buffer back at an output's phase slot and checks its rate, and
       its run on ``pe_core_16`` has not been completed. Rows 35 to 40 (the
       link's control path, the VOQ buffer manager's sub-lists and the
       packer's links) were run once on the merged RTL: all are killed but
       row 35, which leaves a link-local entry put into a data slot's
       control beat unmarked, so it is sent again with the same values and
       no test counts the extra send.
       Rows 5, 16, 17, 26, 33 and 35 survive their tests
       (``dv/mutants/survivors.tsv``). Rows 16, 17 and 26 are equivalent
       by reasoning, without a proof: 26 writes one place past the end of
       an array, 17 counts a two-bit guard the other way round through
       the same number of cycles, and 16 sets a flag that is read only
       after it is written. Row 18, listed as equivalent before, is
       killed by the spray tests' check of the plane queue bound, so that
       reasoning was wrong. Row 13 is waived as equivalent by reasoning,
       without a proof. Rows 7 and 27 now land on other reset lines of
       their files, whose text matches the row.
   * - Fabric build time
     - The fabric is built hierarchically, one library per chip, in 624 s
       of processor time at four planes (``doc/verification.rst``, Run
       time). Splitting Verilator's functions did not shorten it. Each
       library still compiles its own copy of the testbench packages, and
       the ``pe_buffer_32`` unit testbench takes 1,072 to 1,176 s to build.
