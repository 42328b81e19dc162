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
   * - Multicast discard naming
     - Multicast cells discarded at a dead plane are not named to their
       destinations. The multicast chapter discards them without a note, so
       every member waits for ``MCAST_TIMEOUT`` before it frees the segment.
       Naming them in DISCARD entries to every member FI needs the group
       table in the FI.
   * - PE group lookup
     - The PE looks a segment's group up when the segment closes, not at its
       first cell as the PE chapter says. A segment whose input link goes
       down is replicated partial, and its members discard it by its missing
       sequence numbers.
   * - Statistics events not connected
     - In the FI, the CRC limit error bit (the link now reports
       ``crc_limit``) and the plane queue over its bound. The host-side
       input counters are taken at the host pins, not from the packer.
   * - ``make pnr``
     - Not wired. A layout trial of the PE at 16 links did not finish macro
       placement in 20 minutes (``doc/design/timing.rst``).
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
   * - ``fi_reseq_all_wide``
     - The delivery bound check (``a_progress``) fails in both simulators.
       A declared loss waits for a slot in the release engine's three-entry
       queue behind flows that release cells at full load, so a flow waits
       more than 745 cycles. A skip path outside that queue is not built.
   * - ``fi_credit_dwrr_backlog``, ``fi_credit_dwrr_backlog_cap``
     - Over 20,000 cells the weight-2 source gets 0.2437 in Verilator,
       because one grant covers a whole request of up to 167 cells against a
       quantum of 16 cells per weight. With the reset source cap of half the
       pool, the weight-4 source is held to a third of the grants.
   * - ``fi_voq_sched_refresh_full_three``
     - At three addressed entries per control beat, the refresh takes most
       of the scheduler's entry slots, and a changed request waited 2,758
       cycles in the four-state simulator against a bound of ``REFRESH`` / 2.
   * - ``fabric_reset_fi_alone``
     - Passes in Verilator. In the four-state run the host port checker of
       FI 2 port 2 fires at cycle 24,103, eight cycles after FI 2 is reset
       alone (``tvalid`` dropped before ``tready`` on the host side while
       the FI is in reset), although the scoreboard finds no mismatch and no
       loss the rules do not allow.
   * - ``fabric_mcast_egress_stall``, ``fabric_mcast_slow_member``
     - Copies of 9,216-byte multicast packets never arrive. Their segments of
       39 and 54 cells are longer than the PE allowance window of
       min(64, ``MCAST_CAP`` / 2) cells, 32 at the testbench cap of 64, which
       the PE never admits (not yet confirmed by a trace). 36 of 84 and 880
       of 944 copies were delivered.
   * - ``fabric_mcast_plane_fail``, ``fabric_statistics``
     - Multicast copies toward FI 0 are never delivered, after the plane
       fails in the first and for group 51 in the second. Not yet traced.
       ``fabric_statistics_unicast``, which reads the same counters of both
       chips without multicast, passes.
   * - ``pe_top_counters_4``, ``pe_top_counters_16``
     - ``OUT_CELLS`` of the output that is taken down reads one more than the
       model in one class, and at 16 links field 9 of one input reads one
       above the model's range. Neither is traced yet to the PE or the model.
   * - ``pe_buffer_32``
     - The multicast threshold scenario, added to this testbench with the
       multicast datapath after the 32-link test was written on the unicast
       buffer, ends with 128 multicast copies never sent at 32 links
       (Verilator, seed 7). Not yet traced.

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
     - Missed: ``fabric_throughput`` at eight planes, every port at 86.8% of
       its rate with packets of 64 to 9,216 bytes to random destinations,
       delivered 78,885,377 of 88,288,310 offered bytes (0.8935). Every
       packet arrived in the end. The 64-byte and 1,500-byte runs of the list
       have not been run.
   * - Fairness
     - each share within 2% of its weight
     - Missed: ``fabric_fairness`` shares 0.1267, 0.1267, 0.2400 and 0.5066
       against 0.125, 0.125, 0.25 and 0.5, so the weight-2 source is 4.0%
       low. The credit scheduler's unit test gives the cause (see
       ``fi_credit_dwrr_backlog`` above).
   * - Isolation
     - 99% of throughput and 1.2 times the latency
     - Missed: with a 4:1 hotspot into one host port, the worst other flow
       kept 0.7452 of its offered bytes (0.9951 without the hotspot), and
       the 99th-percentile latency from offer rose from 1,945 to 11,433
       cycles, 5.9 times. A flow here is one source host port, all classes
       together.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Timing
     - ``ats_pe_top`` at 32 links misses 450 MHz by 129.8 ps in the write
       allocator's free ring, measured on the unicast buffer before the
       multicast merge, and the PE at 64 links has not been synthesized
       (``doc/design/timing.rst``). The merged VOQ scheduler, which holds
       both the session flush and the paced refresh, has not been
       synthesized as merged.
   * - Small layout margins
     - The layout estimate of ``make synth`` meets the clock by only 2 ps in
       the VOQ buffer manager, 1 ps and 5 ps in the two VOQ scheduler builds,
       3 ps in the resequencer and 11 ps in the egress. The buffer manager
       at the full 32,768 cells has not been synthesized, and the PE read
       choice at 64 links has been synthesized only alone, where it misses
       by 107 ps.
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
   * - Strict class wake
     - A strict flow parked on a static limit wakes on its next request, its
       own credit end or return, or after 1,024 cycles, so a flow whose limit
       software raises waits up to 1,024 cycles.
   * - PE multicast allowance
     - A segment longer than the allowance window, min(64, ``MCAST_CAP`` /
       2) cells, is never admitted, so that FI's multicast stops. A
       multicast cell that a link never delivers shrinks that link's window
       by one cell until the link next goes down. At 16 links with
       ``MCAST_CAP`` of 256, 10 of 16 FIs had no allowance for over 4,000
       cycles and a lone source waited 6,824 cycles, which the PE chapter
       allows.
   * - PE chapter gaps
     - The PE chapter does not say whether a cell with a bad CRC and a bad
       header counts as a header drop, the PE chapter and the register table
       disagree on whether an entry dropped by the route table sets bit 3 of
       ``ERR_STATUS``, and no pause latency is specified. The PE top
       testbench picks a reading for each (``doc/verification.rst``).
   * - PE top testbench
     - Route table writes are tested only with no traffic in flight, no test
       resets a PE under traffic, and the allowance taken back at link down
       is not tested.
   * - Proofs
     - Every proof is bounded, and none is a full proof by induction. The
       resequencer proof reaches no release at its depth of 40 and its
       progress task is undecided, so ``make formal`` fails. The PE buffer
       proof reached a release at depth 16 on the unicast buffer, and its
       harness was joined with the multicast buffer's ports without a new
       run. A planted early splice is not caught by the buffer manager
       proof at its depth of 13 (``doc/design/formal.rst``).
   * - Mutants
     - The rows of the credit scheduler (14, 16), the resequencer (19 to
       21) and the PE buffer (28, 29) are not run in CI, because those units
       still have failing tests. Rows 5, 17, 18, 21 and 26 survive their
       tests (``dv/mutants/survivors.tsv``). Rows 17, 18 and 26 are
       equivalent by reasoning, without a proof: 18 and 26 write one place
       past the end of an array, and 17 counts a two-bit guard the other
       way round through the same number of cycles. Row 13 is waived as equivalent by reasoning, without a proof.
       Rows 7 and 27 now land on other reset lines of their files, whose
       text matches the row.
   * - Fabric build time
     - The fabric is built hierarchically, one library per chip: 938 s at
       four planes and 990 s at eight on a loaded machine. Each library
       still compiles its own copy of the testbench packages, and the
       ``pe_buffer_32`` unit testbench takes 1,072 to 1,176 s to build.
