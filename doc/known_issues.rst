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
   * - PE multicast datapath
     - The group table is built and reached through the indirect table
       access, but nothing looks it up yet. The allowance, the segment hold,
       replication by reference count above one and the release of a segment
       whose input link goes down are not built, so the PE drops multicast
       cells and advertises an allowance of zero.
   * - PE dynamic thresholds
     - The per-output, per-class thresholds, the multicast cap and their
       refusal counts are not built. ``ALPHA`` is a register only.
   * - FI multicast limits
     - Only one multicast segment can be open in the FI at a time, and
       multicast cells discarded at a dead plane are not named to their
       destination. A multicast drop for lack of egress room is counted but
       raises no error bit.
   * - New session and restart
     - Not built in any unit. The scheduler has no per-peer session state,
       the flag bits of addressed entries are sent as zero, there is no quiet
       time after reset, the credit scheduler's flush port is tied off, the
       egress does not flush a restarted source, and no unreachable source is
       reclaimed (review cases DR-2 and R2-3).
   * - Shared VOQ buffer
     - Cell ``c`` still belongs to host port ``c`` mod 4, so one port uses at
       most a quarter of the buffer, and queue and class counts (and so the
       host stop) leave out a port's open and pending cells. Unit test
       ``fi_ingress_shared`` and fabric test ``fabric_voq_port_share`` fail.
   * - Statistics events not connected
     - The counters and error bits exist, but these event inputs are driven
       by zero in the tops: VOQ admission drop, packer drop reason, egress
       cells delivered, discards, losses and multicast drops per class, the
       quiet drop, the CRC limit and the plane queue over its bound, and in
       the PE every per-link, per-class and error event beyond the input and
       output events.
   * - Control refresh at full size
     - The reset ``REFRESH`` of 256 is kept. At 64 FIs the VOQ scheduler
       meets an interval of 12,288 cycles and the credit scheduler one of
       1,024 (2,048 by construction), and ``fi_credit_refresh_full_256``
       fails. The reset value and the timeouts derived from it are not yet
       changed.
   * - ``make pnr``
     - Not wired. A layout trial of the PE at 16 links did not finish macro
       placement in 20 minutes (``doc/design/timing.rst``).
   * - ``make coverage``
     - Wired, but run on the CSR tests only (95.2% of lines, 89.7% of
       branches in ``ats_csr``). The whole suite has not been measured.

Failing tests kept as known issues
----------------------------------

Each is listed in its ``tests.txt`` with the same reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``fabric_reset_fi_alone``, ``fabric_fi_double_reset``,
       ``fabric_fi_power_off``
     - The new session is not built, so flows stall after an FI is reset
       and credit of a dead FI is never reclaimed.
   * - ``fabric_pe_reset_in_restart``
     - The new session is not built, so a PE reset during an FI's restart is
       not recovered as the credit protocol chapter requires.
   * - ``fabric_mcast``, ``fabric_mcast_failed_plane``,
       ``fabric_mcast_groups``, ``fabric_mcast_fi_off``,
       ``fabric_mcast_egress_stall``, ``fabric_mcast_slow_member``,
       ``fabric_mcast_plane_fail``, ``fabric_statistics``
     - The PE multicast datapath is not built, so no multicast copy arrives.
       In ``fabric_statistics`` every link and drop counter matched the
       model.
   * - ``pe_top_counters_4``, ``pe_top_counters_16``
     - ``OUT_CELLS`` of the output that is taken down reads one more than the
       model in one class, and at 16 links field 9 of one input reads one
       above the model's range. Neither is traced yet to the PE or the model.
   * - ``fabric_stop_honoured``
     - The port's quarter of the split VOQ buffer fills before the hot
       queue's count of spliced cells reaches its raise level, so the stop
       bit is never raised, ``tready`` is low for up to 732 cycles and the
       idle flow keeps 0.43 of its rate.
   * - ``fabric_voq_port_share``, ``fi_ingress_shared``
     - The VOQ buffer is still split among the host ports.
   * - ``fabric_random_unicast_8planes``
     - It passes, in both simulators, but its Verilator build took 1,600 s in
       CI against the runner's limit of 1,800 s, so it is kept as a known
       issue in Verilator until the build is shorter. Its four-state run is
       required.
   * - ``fi_reseq_all_wide``
     - The delivery bound check (``a_progress``) fails: a loss declared by
       the sweep is held back while the sweep's skip register stays full, so
       a flow waited 745 cycles against a bound of 744.
   * - ``pe_core_4``, ``pe_core_16``
     - These passed before the link took beat 0 only in its ready cycle. With
       the testbench's FI-side producer following that rule, addressed
       entries on loss-free links go missing at their destination FI (first
       at cycle 4,908 at 4 links). The cause, in the PE entry switch or the
       link, is not yet traced.
   * - ``fi_credit_refresh_full_256``
     - The credit scheduler needs 704 cycles to resend every grant at 64 FIs.

Targets
-------

Each figure was measured by ``make long`` (``dv/fabric/long_tests.list``) at
seed 1 in Verilator, on the RTL before the end-to-end cell CRC was merged.

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - Target
     - Requirement
     - Result
   * - Throughput
     - at least 97% of offered traffic
     - Not measured. The four-plane fabric carries about half of the
       offered 800 Gb/s, and the run at eight planes does not build within
       the limit. The four-plane test printed a ratio above one because it
       counts only packets the host has taken.
   * - Fairness
     - each share within 2% of its weight
     - Missed: shares 0.1267, 0.1267, 0.2399 and 0.5067 against 0.125,
       0.125, 0.25 and 0.5, so the weight-2 source is 4.0% low.
   * - Isolation
     - 99% of throughput and 1.2 times the latency
     - Missed on latency: the other flows kept all of their offered bytes,
       but their 99th-percentile latency rose from 1,888 to 8,193 cycles,
       4.3 times.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Timing
     - ``ats_fi_egress`` misses 450 MHz by 316.1 ps (from the allocator's
       taken rows through the read grants to the walkers and free bitmaps,
       with the layout estimate 5 ps inside the clock) and ``ats_pe_top`` at
       16 links by 564.6 ps (unbuffered nets of high fan-out in the CSR's
       PE counters), and at 32 links the PE read choice misses by
       1,428.6 ps (``doc/design/timing.rst``). The credit scheduler meets
       the clock by 3.1 ps only.
   * - Elaboration findings
     - ``make elab`` reports, without failing, reads that can pass the end
       of an array in ``ats_pe_buffer_read_arb.sv`` and
       ``ats_csr_counters.sv``.
   * - Modulo on signals
     - The egress class rotation (``ats_fi_egress_walk.sv``), the egress bank
       rotation (``ats_fi_egress_alloc.sv``) and the PE read lane rotation
       (``ats_pe_buffer_read_arb.sv``) take a signal modulo a constant, which
       synthesis builds as a small divider. They are to be written as
       wrapping counters or tables.
   * - Strict class stops lower classes
     - A strict-class flow whose request is above the pool or a limit is
       picked every cycle by the credit scheduler and stops the classes
       below it.
   * - Cell refused at beat 0
     - A cell whose link leaves UP between its read start and beat 0 is
       released without a discard entry, so its destination recovers it by
       the loss timeout.
   * - Discard window
     - The resequencer does not check a discarded number against its
       window, so a number outside it waits until the flow passes it.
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
   * - Fabric testbench measurements
     - The throughput test counts offered bytes only for packets the host
       has taken, the isolation test counts offered and delivered over the
       same packets, and the fairness test sums whole 9,216-byte packets,
       which gives about 1.6% granularity.
   * - Top APB checker
     - It allows three wait states on every read, while the specification
       allows them on a counter's low word only.
   * - Proofs
     - Every proof is bounded, and none is a full proof by induction. The
       resequencer proof reaches no release at its depth of 40, its progress
       task is undecided, and the PE buffer proof no longer reaches a
       release, so ``make formal`` fails (``doc/design/formal.rst``).
   * - Mutants
     - Rows 14 to 19 and 26 to 29 have not been run, and rows 5, 9, 12 and
       21 survive their tests (``dv/mutants/survivors.tsv``). Row 9 survives
       since the VOQ scheduler was pipelined. Row 13 is waived as equivalent
       by reasoning, without a proof.
   * - Fabric build time
     - The four-plane fabric takes 13 to 40 minutes to compile in Verilator
       with the machine loaded, and the eight-plane one longer, because
       Verilator emits the logic of every chip instance separately (194 MB
       of C++ at four planes).
