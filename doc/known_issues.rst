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
   * - Statistics events not connected
     - The host-side input counters of the FI are taken at the host pins,
       not from the packer.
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
   * - ``make coverage``
     - Wired, but run on the CSR tests only (95.2% of lines, 89.7% of
       branches in ``ats_csr``). The whole suite has not been measured, and
       the hierarchical fabric build has not been run with coverage.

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
   * - ``fabric_mcast_slow_member``
     - Three of 954 copies of 9,216-byte packets, from FI 1 port 1 to the
       slow FI 3, never arrive (951 delivered). Not yet traced. The PE
       may refuse them at the dynamic threshold of the multicast queue
       toward the paused FI 3, which the test does not allow.
   * - ``pe_buffer_64``
     - In the four-state simulator only, because the Verilator build has
       not been tried at this size. Outputs 56 and 62, which choose in
       the last read stage, leave slots idle with cells waiting up to 96
       cycles under the permutation by 9, against the 50 cycles the PE
       chapter allows, and that permutation's latency reaches 139 cycles
       against 80. The hot-output scenario leaves 1,245 of its 3,728
       cells unsent at the end of its drain of 20,000 cycles, so the
       full-buffer scenario finds 2,854 free rows instead of 4,096. Not
       yet traced whether the testbench does not scale to 64 links. The
       multicast scenarios pass.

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
       the reset limits and 0.9849 with both limits at 2,048, which the
       multicast budget of the egress (review case R2-6) does not allow
       as it stands. The 1,500-byte run gave 0.9762 and the 64-byte run
       0.6475 (hosts sending back to back), both measured with a VOQ
       scheduler change that was withdrawn, so neither is a figure of the
       present RTL.
   * - Fairness
     - each share within 2% of its weight
     - Missed: ``fabric_fairness`` shares 0.1266, 0.1266, 0.2398 and
       0.5069 over 20,000 cells against 0.125, 0.125, 0.25 and 0.5, so
       the weight-2 source is 4.1% low. A run of the same build over
       80,000 cells gave 0.1257, 0.1256, 0.2472 and 0.5015. The credit
       scheduler's unit tests at these weights now meet, and the weight-2
       source is about 200 cells short in both windows, which points at
       the state when counting starts. Not yet traced.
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
       against 1,586. No test yet sends other traffic from the hot host
       port itself. A flow here is one source host port, all classes
       together.


Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Timing
     - ``ats_fi_egress`` misses 450 MHz by 20.4 ps, from the resequencer
       sweep's discard RAM read through the note update to its write
       data; it met by 13.8 ps before the multicast cut notes and the
       release turns were merged. ``ats_pe_top`` at 16 links meets 450
       MHz by 12.6 ps (the layout estimate by 10 ps) since the class
       statistics' drain choice is registered. At 32 links it missed by
       198.5 ps, before that change, in the write candidate through the
       lane's group decode to a free count, with the class statistics
       next at 171.1 ps. The PE at 64 links has not been synthesized to
       the end: the run was stopped after 883 s in logic optimization
       when the machine ran short of memory.
   * - Small layout margins
     - The layout estimate of ``make synth`` meets the clock by only 2 ps
       in the VOQ buffer manager and 3 ps in the resequencer alone, and
       by 17 ps in the VOQ scheduler at 1,024 cells. The buffer manager
       at the full 32,768 cells has not been synthesized.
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
   * - Buffer manager tables
     - The next-cell and segment-link tables stay in flops of their own,
       because the RAM wrapper form missed the dequeue loop by 189 ps.
       Above 1,024 VOQ cells that loop runs through macros and has not been
       synthesized.
   * - Buffer manager link slots
     - A next-cell link can be read one cycle after it lands. The queue
       checker asserts that it has landed, and the bounded proof does not
       reach that case.
   * - Free cell reserve
     - The packer admits a packet only while 176 free cells (four ports of
       44) are left, or its port's own spares cover 44, which holds back 17%
       of a 1,024-cell buffer.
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
       ``MCAST_TIMEOUT``. An FI link that is DOWN for under 48 cycles
       while the PE link stays UP takes the PE's outstanding allowance as
       used, and the two counts can stay apart (by reasoning, not
       tested). No spray unit test fails a link inside a multicast
       segment, so the sending of cut notes is exercised by the fabric
       test alone.
   * - Resequencer release engine
     - ``ats_fi_reseq_release.sv`` holds about 1,100 lines of logic, past
       the 600 at which a module is split.
   * - Strict class wake
     - A strict flow parked on a static limit wakes on its next request, its
       own credit end or return, or after 1,024 cycles, so a flow whose limit
       software raises waits up to 1,024 cycles.
   * - Capped flow round wait
     - A weighted flow held by its own ``SOURCE_CAP`` keeps its round
       open for up to 127 cycles without a weighted grant, once per grant
       it receives. A capped flow whose credit frees its next segment
       more slowly than that loses its extra share.
   * - PE multicast allowance
     - The allowance window is 127 cells, the longest segment an FI
       forms, so below a ``MCAST_CAP`` of 254 only one input link holds a
       window at a time. At 16 links with a cap of 256 a source can wait
       about 51,000 cycles for its first window, because every UP link is
       topped up whether or not its FI sends multicast. A lost first cell
       costs its link the cells of its segment until the link leaves UP,
       because no entry carries the FI's count to the PE.
   * - PE lane admission
     - With single-cell segments on every input above eight links, the
       replication engine, at one enqueue per cycle, falls behind and
       segments are dropped as room errors.
   * - PE read stages at 64 links
     - An earlier read stage always wins a group conflict, so at 64 links
       the outputs that choose in the last stage can idle past the 50
       cycles the PE chapter allows (``pe_buffer_64``). The stage order
       must rotate between lane pairs.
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
       is not tested.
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
       multicast and fires on ``pe_buffer_4``, so no CI test runs it. A
       planted early splice is not caught by the buffer manager proof at
       its depth of 13 (``doc/design/formal.rst``).
   * - Mutants
     - The rows of the PE buffer (28, 29) are not run in CI, because
       ``pe_buffer_64`` fails. Rows 5, 16, 17 and 26 survive their tests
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
     - The fabric is built hierarchically, one library per chip: 938 s at
       four planes and 990 s at eight on a loaded machine. Each library
       still compiles its own copy of the testbench packages, and the
       ``pe_buffer_32`` unit testbench takes 1,072 to 1,176 s to build.
