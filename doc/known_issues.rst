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
     - Wired unit by unit at the layout size set. Its default list lays
       out, times at both corners and proves equal to their RTL every unit
       of both chips but the egress cell buffer, the VOQ buffer manager,
       egress, PE buffer and PE ingress by their submodules (timing closure note, section Layout).
       The egress cell buffer and the whole VOQ cell buffer, 128 SRAM
       macros each, miss hold from their inputs and setup to their outputs
       at a clock latency of 700 to 1,100 ps. They stand last in the
       default list, so plain ``make pnr`` fails on them. The cell buffer is laid out by one of its
       columns, but the egress cell buffer has no entry that passes. The
       logic that the four large units hold outside their submodules (about
       54,000 cells, most in the PE buffer), the paths between submodules
       and the whole chips are not laid out. Ten of the thirteen units laid
       out before the pin layer and hold hooks were added have not been
       laid out again with them, and the whole default list has not been
       run in one ``make pnr``.
       The gate-level step of ``make pnr`` runs a unit test of the link on
       the link's synthesized netlist. The top-level tests on the
       synthesized netlist of each chip, at its testbench's size, run in
       ``make gate`` (Verification, Gate-level runs) and not on a routed
       netlist.
   * - Coverage figures
     - ``make ci`` leaves coverage out by default, because coverage adds
       about 12,000 s of processor time to a test step that is already
       over the CI limits (Verification, Run time). ``make coverage`` and
       ``make ci CI_COVERAGE=1`` measure it. The one clean-clone run with
       coverage on gave every unit 90% or more of its lines and branches
       over the unit and PE top tests (all units 99.5% of lines, 98.7% of
       branches; the lowest, the spray, 97.6% and 94.8%), but it predates
       the fabric's coverage build, so the fabric tests were not counted
       and the FI top level was not measured, and three tests that failed
       in that run left no data. The fabric's coverage build has since
       passed ``fabric_one_packet`` and written its data, and no run of the
       whole suite with it has been made. The coverage step fails only
       when the figures cannot be read, until ``COVERAGE_REQUIRED`` is set.
       The cover points of the fabric tests table have no cover
       statements, so the database does not count them.
   * - CI run time
     - Not measured on two cores. The latest clean-clone ``.ci/run`` (CI
       set, an empty home folder and a cold compiler cache, eight cores
       shared with one Verilator build at the lowest priority for most of
       the run) passed in 1,614 s: lint 107 s, the test step 1,276 s (335
       passed, 0 failed, 8 known), elab 6 s, the proofs beside the tests
       (432 s), and the mutant step 225 s on eight jobs (41 rows, 37
       killed, 4 proved, 0 waived, 0 known survivors, 0 failed). That is 27
       minutes on eight cores, inside the aim of 30 only just. The test
       step took 8,778 s of processor time, the mutant step 1,322 s, and
       the proofs about 430 s of one core, so with lint (at most 860 s) the
       run needs about 11,400 s of processor time, about 95 minutes on two
       cores if they stay busy, inside the 120-minute limit. It has not
       been run on two cores. The larger processor times
       below were measured on a machine under heavy load. The run before it passed in 1,348 s
       with 321 tests, and an older one in 3,236 s with eight cores shared
       with one layout run. An earlier
       clean-clone ``.ci/run`` with an empty home
       folder, on eight cores, ran lint in 199 s and the test step in
       3,137 s (293 passed, one failed), ended elab and the proofs by
       3,353 s and then left the mutants out, because ``fabric_plane_flap``
       had failed (see the weaknesses). The mutant step alone, ``make
       mutants`` on four jobs, took 1,735 s for the 38 rows (5,907 s of
       processor time). Computed from the measured parts with the runner's
       schedule (Verification, Run time), ``make ci`` takes about 26,200 s
       of processor time, 54 minutes on eight cores and 3 hours 38 minutes
       on two, against 30 and 120 minutes. The test step alone takes
       18,200 s, more than either limit allows (about 14,400 s). Its
       largest shares are the 50 Verilator builds (7,838 s), the 49
       Verilator runs of the fabric (6,331 s, of which about 2,650 s is
       the bring-up that every fabric test starts with) and the ten runs
       of the VOQ buffer manager at 32,768 cells (2,162 s). At
       ``OPT_FAST=-O2`` the fabric's runs took 29% less and its build
       twice as long, about even over a CI run, and that run speed was
       measured at a far lower load than the ``-O1`` figures. The fabric
       has not been built at ``-O0`` or with another number of output
       groups than eight. Since the mutant step's measured time rows 42
       to 44 have been added and rows 13, 16, 17 and 26 run proofs in place
       of their tests. ``make mutants MUTANT_ARGS="--no-baseline --record
       -j 2"`` on the 41 rows took 2,484 s on two jobs of a loaded machine,
       3,782 s of processor time for the 37 rows that run tests, and ended
       with 34 killed, 4 proved, 0 waived, 3 known survivors and 0 failed,
       before rows 5, 33 and 35 were killed by their new tests.
   * - Gate-level tests in CI
     - The tests on the chip netlists run in ``make gate``, which ``make
       regress`` calls, and not in ``make ci``. CI is already over both of
       its time limits, and the FI synthesis and the fabric run on its
       netlist took about 43 minutes in a row, over the 30-minute limit by
       themselves (Verification, Gate-level runs).
   * - PE top tests at 64 links in CI
     - The Verilator builds of ``pe_top_unicast_all_64``,
       ``pe_top_mcast_64`` and ``pe_top_link_down_64`` run in ``make
       regress`` only (``ci_sims=none``). With no compiler cache the build
       took 662 s (910 s of processor time) on a shared machine, and once
       3,161 s at a load average of 20 to 27. CI runs the unicast and
       link-down tests, and ``pe_top_permutation_64``, in the four-state
       simulator instead (``pe_top_unicast_all_64_sim``,
       ``pe_top_link_down_64_sim``), which builds the 64-link PE top in
       seconds and ran each of the three in about a minute. All three
       pass, and the multicast test at 64 links has no four-state line in
       CI.

Failing tests kept as known issues
----------------------------------

Each is listed in its ``tests.txt``, or for the gate-level tests in
``dv/gate/gate_tests.list``, with the same reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``fi_voq_sched_refresh_full_three``
     - At three addressed entries per control beat, the refresh takes most
       of the scheduler's entry slots, and a changed request waits longer
       than ``REFRESH`` / 2. At seed 2, the seed of its line, it waited
       2,758 cycles in the four-state simulator, and Verilator passes. At
       seed 5 it waited 4,241 cycles in Verilator, and the four-state
       simulator passes. Seed 3 passes in both. CI runs it in Verilator
       alone, so it passes there.
   * - ``fi_voq_sched_late_returns``
     - In the four-state simulator at seed 2, the seed of its line, VOQ 16
       requests a total of 108 against a grant of 72 at cycle 2,874, past
       the request window of 32 that the test sets. The same run at
       dequeue latencies of 2 and 4 fails at the same cycle with the same
       totals, so the latency plays no part. Verilator passes, as do the
       four-state runs at seeds 3 and 4. The cause has not been traced. CI
       runs it in Verilator alone, so it passes there.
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
     - Passes at seed 1, the seed of its line, in both simulators. At
       seed 2 both simulators fail the same way: the scoreboard found 36
       unicast packets lost outside the loss windows, 34 of them between
       FIs other than FI 1, the FI that is reset, and 26 copies stayed
       outstanding from cycle 71,150 to the end of both drains. Not yet
       traced.
   * - ``pe_top_plane_down_16``, ``pe_top_output_flaps_16``,
       ``pe_top_plane_down_64_sim``, ``pe_top_output_flaps_64_sim``
     - After an outage shorter than the time an output needs to discard what
       it holds at its link rate, the output sends the rest of a multicast
       copy that was queued before the outage, without the copy's first
       cells. The PE chapter discards every cell queued when an output link
       leaves UP (Cells) and sends a multicast entry whole (Multicast). In
       ``pe_top_output_flaps_16`` a 9-cell copy queued on output 13 44
       cycles before a 580-cycle outage left from cell 2 on after the
       return, and in ``pe_top_plane_down_16`` output 1 sent cells of a copy
       after a 1,500-cycle outage of every link without the 16 cells before
       them. At 64
       links the four-state lines fail the same way, output 63 sending a
       copy from its seventh cell on 3 cycles after every link was UP
       again. The same
       tests with outages of 3,000 cycles or more
       (``pe_top_output_flaps_long_16``, ``pe_top_plane_down_long_16``) and
       the 4-link lines pass, and at 4 links 6 of 20 seeds (60 to 79) of the
       flap test with ten flaps fail the same way. Not yet traced.
   * - ``pe_top_plane_down_pause_4``
     - A multicast copy whose class is paused by its destination FI when
       the output link leaves UP is kept through the outage and sent after
       the link is back, once the pause is released. At seed 49 a 32-cell
       copy to output 1, made 5,400 cycles before and paused from 1,000
       cycles before a 1,500-cycle outage of every link, left output 1 from
       cycle 12,018, 645 cycles after the return. The PE chapter (Cells)
       discards every cell queued when an output link leaves UP. Not yet
       traced.
   * - ``pe_top_mcast_64``
     - Run with ``run_tests.py --filter '^pe_top_mcast_64$' --sim
       verilator -j 2 --build-timeout 5400``, every link trains (UP at both
       ends 88 cycles after the links are enabled), and the test delivered
       12,286 unicast and 23,909 multicast cells with a clean scoreboard and
       counters, but 4,119 cells of copies were refused at the dynamic
       thresholds, above the test's bound of one in ten of the cells
       delivered. Whether the bound or the thresholds are wrong at 64 links
       is not yet decided. That run was made on the RTL before the timing
       changes of the next-pointer write, the releases, the frame timers,
       the allocator and the multicast allowance described in the timing
       closure note (Hierarchical synthesis). The four-state simulator
       (through ``pe_top64_sim.f``) gave the same figures on the RTL before
       a PE buffer output could ask for a read while one was in flight,
       and 24,074 multicast cells delivered against 3,954 refused with an
       earlier form of that change, whose multicast picks did not wait for
       the output's unicast reads. On the present RTL, run in the
       four-state simulator from a test list of its own, it delivered
       12,286 unicast and 23,855 multicast cells with a clean scoreboard,
       and 4,173 cells of copies were refused. It has not been run in
       Verilator on the present RTL.
   * - ``fabric_statistics``
     - At seed 1 PE 1 counts ``HDR_DROP`` 2 against a model of 0. The cell
       that the test drops on FI 0's plane 1 up link is the first cell of a
       multicast segment, and the segment's two later cells reach PE 1 with
       no open segment, which the PE drops and counts in ``HDR_DROP`` as the
       specification says. The test expects ``HDR_DROP`` 0 whatever cell its
       faults hit, so it fails whenever a fault lands on a multicast first
       cell or last cell. It passed before the credit loop changes, which
       moved the fault onto that segment. The model of the test has not been
       extended to these drops.
   * - ``fabric_shared_room``
     - A class-0 flow from FI 1 port 0 to FI 0 kept every byte it offered,
       but its p99 latency from offer rose from 690 to 1,003 cycles (1.45
       times, target 1.2) beside class-1 traffic that feeds FI 0 port 1
       threefold. FI 0's egress held 1,696 unicast cells on average (at
       most 1,992), and with the credits outstanding they reached 2,047 of
       the ``TOTAL_LIMIT`` of 2,048, so the class-0 flow waited for the
       total room that only port 1 frees. The reset ``CLASS_LIMIT`` of class
       1 equals ``TOTAL_LIMIT``, so class 1 alone can fill that room. The
       test has not been run with a lower class limit. It was measured with
       a build whose egress sampling could run up to a few hundred cycles
       past the window. The sampling now stops inside the window, and that
       build has not been run yet.

Targets
-------

Each target figure was measured by ``make long``
(``dv/fabric/long_tests.list``) at seed 1 in Verilator, with sources that
offer on a fixed schedule and sinks that count every transfer. The shorter
runs that trace a cause were made on the same RTL at seed 1 with the
plusargs named. Their testbench read the pool inside the window and could
sample the egress past its end, which stretched those windows by 8 to 276
cycles. Both now happen outside the window, which has not been run yet.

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
       destinations, delivered 83,677,448 of 88,288,310 offered bytes
       (0.9478) at seed 1 on the present RTL. Every packet arrived in the
       end. The up links carried 0.9104 to 0.9265 of their cell slots, and
       97% of the offered bytes needs about 0.942 at the 0.983 of chunks
       that the cells fill. Seeds 2 to 6 of the same line gave 0.9576,
       0.9510, 0.9602, 0.9621 and 0.9594. The list line holds 0.9478 as a
       floor, so ``make long`` fails the run below it. The run is bound by
       credit, and every cycle on the credit loop costs throughput. The
       loop is as short as it was before the timing fixes in the PE (cell
       and entry latency, ``pe_top_latency_*``) and several cycles shorter
       in the FI's entry hubs and credit scheduler (``make latency``). The
       shortfall shows at the sources' sending. In a shorter run of the
       same load on earlier RTL (a window of 20,008 cycles, 0.9533) every
       FI held 54 or more granted cells that it had not sent in 94% to 99%
       of the 100-cycle intervals, and its up links then carried only 0.905
       to 0.966 of their cell slots. No destination limit held grants back.
       More credit still lifts the sending. With ``CREDIT_POOL`` at 88 (704
       cells) a 10,008-cycle window after 15,000 cycles of warm-up passed
       1.0113 of its offered bytes on earlier RTL. With FI 0 sending alone
       (``fabric_throughput_one_source``) at the reset pool its up links
       carried 0.9685 and it delivered all it offered. An FI therefore
       keeps its links full only with more granted cells than a pool of
       352 shared by four sources leaves it. This points to the VOQ
       scheduler and the spray (how they choose among the destinations
       that hold credit, and the picks lost to eligibility three cycles
       old) or to the pool size. These shorter runs and the 1,500-byte and
       64-byte runs have not been repeated on the present RTL.
   * - Isolation
     - 99% of throughput and 1.2 times the latency
     - Missed in both cases. In the second case (``fabric_isolation``, four
       planes) the worst other flow (FI 0 port 0) passed 0.9613 of the
       bytes it offered in the window, where the worst flow without the
       hotspot passed 0.9962, and the 99th-percentile latency from offer
       rose from 1,893 to 8,564 cycles, 4.5 times. Packets to the other FIs
       kept their latency (p99 1,486 to 1,858 cycles), and packets to the
       hot FI 0 in the other classes reached p99 10,906 cycles against
       1,537. With every ``CLASS_LIMIT`` at 1,024 the run gave 0.9600 and
       p99 8,572, so the class room is not the cause.
       In an instrumented repeat of the run, whose windows ran up to 276
       cycles long, FI 0's four down links carried
       0.9910 of their cell slots with the hotspot (0.8602 without it), its
       pool had less than 54 cells of room in 81% of samples, and its
       egress held at most 163 unicast cells. Class 1 took 2,737 of the
       14,314 cells FI 0 granted (0.19), close to the share of its four
       flows among the 24 that request FI 0. The other flows to FI 0 offer
       about 96 bytes a cycle, 83% of the about 116 bytes of payload a
       cycle that four plane links carry, so at four planes FI 0's links
       and pool, not its port 1, are the bottleneck, and the credit
       scheduler's round robin over flows gives the hot class more of them
       than the other classes leave free.
       In the main case (``fabric_isolation_mixed``, eight planes) the
       99th-percentile latency of the other flows went from 1,777 to 1,925
       cycles (1.08 times, met) and the hot FI 0 passed 0.2501 of its
       offered bytes, but the worst other flow (FI 3 port 1 to FI 3) passed
       0.9532 of its offered bytes, where the worst flow without the
       hotspot (FI 0 port 1 to FI 1) passed 0.9598. That check is
       therefore not decided by the run (see Isolation throughput
       estimate).
   * - Fairness
     - each source within 2% of its weight's share over 20,000 cells
     - Missed: in ``fabric_fairness_near_share`` FI 0's own source offers
       its full rate on a fixed schedule and the other three offer 600 per
       thousand, each more than its weight's share of the port. Over the
       20,000 cells from the end of the 5,000-cycle warm-up the weights 1,
       1, 2 and 4 received 0.1324, 0.1323, 0.2609 and 0.4744, and in the
       first 4,000-cell block 0.1622, 0.1527, 0.3103 and 0.3748. Seed 2
       gives the same shares. With the other three at 520 per thousand the
       window gave 0.1381, 0.1381, 0.2552 and 0.4686. With every source at
       full rate on a fixed schedule (``fabric_fairness_full_rate``) the
       shares were 0.1266, 0.1255, 0.2494 and 0.4985, and at 868 per
       thousand (``fabric_fairness``) 0.1247, 0.1265, 0.2513 and 0.4975,
       both within the target.
       The miss comes from the start-up of FI 0's egress. Counts printed
       with ``+trace_period=500`` show the planes bringing FI 0 about 0.48
       cells a cycle, against the 0.26 that port 0 passes, until its egress
       holds about 2,030 cells, near ``TOTAL_LIMIT`` (2,048), at about
       cycle 31,000, 4,400 cycles into the window. Until then
       ``TOTAL_LIMIT`` holds no grant back, and the weight-4 source's host
       never meets ``tready`` low before cycle 39,500, so that source
       gets only the 0.16 cells a cycle that it offers and the other three
       take the rest. The egress passes the backlog in the order it
       arrived, until about cycle 39,000. The credit scheduler weighs its
       sources only once ``TOTAL_LIMIT`` or a ``CLASS_LIMIT`` holds grants
       back, and it has no limit for one egress port, because its flows
       are a source FI and a class. The same load with a warm-up of 15,000
       cycles (``+warmup=15000``) gave 0.1247, 0.1266, 0.2503 and 0.4984,
       and with ``TOTAL_LIMIT`` written to 512 (``+fi_total_limit=512``)
       0.1247, 0.1247, 0.2494 and 0.5012, as did every source at full rate
       with that limit. The reset value of ``TOTAL_LIMIT`` is not changed,
       because the effect of a smaller limit on throughput and isolation has
       not been measured and a new value would need a new layout of the FI.


Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Unicast refusals at a PE at its multicast cap
     - In ``fabric_mcast_cap_plane_fail`` the unicast packets all arrive only
       while the PE outputs refuse enough multicast copies. When a PE buffer
       output could take a multicast pick while its unicast reads were still
       requested or in flight, PE 0 refused about half as many copies toward
       FIs 0 and 1, held more of them, and refused 14 class-3 (seed 1) and 22
       class-1 (seed 4) unicast cells at its dynamic thresholds, so packets
       to FIs 0 and 1 were lost. Multicast picks now wait for the output's
       unicast reads, and seeds 1 to 5 pass. How far the test is from that
       loss has not been measured, and no PE top test reproduces it: the
       outage and flap tests gave the same results with and without the
       multicast picks taken early.
   * - Plane failure tests and the PE's multicast share
     - The first form of the overlapped read requests, in which a PE output
       could take a multicast pick while its unicast reads were in flight
       (see the item above), lost unicast packets in
       ``fabric_mcast_cap_plane_fail`` at seeds 1 and 4 and passed at seeds
       2 and 3. The PE cell trace showed PE 0 refusing 14 class 3 (seed 1)
       and 13 class 1 (seed 4) unicast cells for its output link 0 at the
       dynamic threshold, all counted in ``OUT_REFUSED``, while that output
       sent at its full rate with a fair share per class. That form was
       measured on a scratch copy of the RTL before its merge.
       ``fabric_plane_fail_classes`` did not find the loss at seeds 1 to 4,
       nor with one outage of 12,000 cycles (seeds 1 to 3) or 15,000
       cycles (seeds 1 to 4). No fabric test checks the PE's multicast
       share or its free rows, which the ports do not show, so a PE change
       of this kind is found by one test at half the seeds tried.
   * - Timing
     - Plain ``make synth`` fails on both chips, synthesized flat at full
       size. The FI at 32,768 cells misses by 179.9 ps (layout estimate met
       by 6 ps), on 203 endpoints: the spray's multicast counts behind the
       late allocation valid (-179.9 ps, fixed since in the spray but not
       measured in the flat FI), a packer lane into the free pool
       (-114.0 ps), the CSR's FI statistics (-76.4 ps), the VOQ scheduler's
       wanted sets (-68.1 ps), the resequencer's release (-66.9 ps), a link
       receiver and the credit scheduler (-20.5 and -16.1 ps). It missed by
       688.2 ps before the fixes of the timing closure note. The PE at 64
       links misses by 302.3 ps (layout estimate met by 9 ps), on 568
       endpoints: a link's cell start into the allocator's free counts
       (-302.3 ps) and a row group's write stage (-132.4 ps), an output
       scheduler's round robin (-160.3 ps) and the class statistics
       (-84.0 ps). Fixes of these four are in the RTL, but the flat PE run
       with them ran out of memory beside other jobs and has no figure.
       Inner paths of both chips move by 100 to 400 ps from run to run, so
       each fix in a flat run has shown new misses elsewhere. A design-rule
       limit on fan-out and transition in the constraints was tried on the
       FI and made it worse (-694.5 ps), so it is not used. The figures
       below are older.
       ``ats_pe_top``, synthesized with its units kept (``make synth
       NPROC=4 SYNTH_BUILDS=rtl/pe.f:ats_pe_top
       SYNTH_PARAMETERS="NUM_LINKS=16 PE_CELLS=1024"
       SYNTH_KEEP='$(PE_SYNTH_UNITS)'``), misses 450 MHz by 27.5 ps at 16
       links, inside the CSR block, in a link counter's flush add (runs
       with ``NPROC=2`` and ``NPROC=4`` gave the same figures). The inner paths of the CSR block and the link
       move by about 100 ps from run to run, and the link meets by 5.9 ps
       in that run. Its layout estimate meets by 35 ps. The 32 and 64-link
       figures below are from runs before a PE buffer output could request
       a read while another was in flight. The next-pointer write, the
       release of bad rows, the frame counter's fan-out, the allocator's
       free counts and the multicast allowance, which missed by up to
       537.2 ps before, now meet. At 64 links it misses by 878.6 ps
       (layout estimate by 107 ps), on nets of high fan-out across kept
       borders: the route table's entries into
       the entry switch (-878.6 ps), the inputs and the CSR block, the
       registered next-pointer write through a group's forward into the
       queue heads (-714.2 ps) and the outputs, and the write unit into the
       replication and queue units (timing closure note, Hierarchical
       synthesis). These are not yet pipelined. At 32 links it misses by
       127.1 ps (layout estimate meets by 30 ps), from the write unit's
       lane input through the queue choice to a queue count, with the route
       table's entries into the entry switch and the inputs, and paths
       inside the read arbiter, the CSR block and the entry switch, also
       short. The allocator alone at 64 links meets by 22.7 ps. The queue
       unit alone at 64 links (``make synth
       SYNTH_BUILDS=rtl/pe.f:ats_pe_buffer_queues
       SYNTH_PARAMETERS="NUM_OUTPUTS=64 LANES=8 PTR_WIDTH=12
       COUNT_WIDTH=13"``) meets by 22.7 ps, with its count held as the
       count before and the last change. The flat PE top at 64 links
       (``make synth``) missed by 297.5 ps, and its five groups of failing
       paths in the buffer and the output scheduler are cut in the RTL
       (timing closure note, Results), but it has not been synthesized
       again since. The buffer alone at 32 links
       (``SYNTH_PARAMETERS="NUM_LINKS=32 PE_CELLS=2048"``) still misses, by
       152.9 ps (layout estimate meets by 75 ps), from the route table's
       port into replication, and by 33.4 ps from the allocator's held write
       groups into the read choice.
       ``ats_fi_voq_bm`` at 32,768
       cells misses by 186.1 ps, inside the free pool and the queue
       unit, and no path of its cell buffer has less than 200 ps of
       slack. At 1,024 cells it misses by 25.3 ps inside the queue unit,
       from ``s1_turn`` to ``last_tails_q``, where the RTL before the cell
       buffer's bank stages had 196.6 ps (timing closure note). The cause
       has not been found. The flat FI at 32,768
       cells (``make synth NPROC=3 SYNTH_BUILDS=rtl/fi.f:ats_fi_top``)
       misses by 424.5 ps, from the VOQ scheduler's select into the
       spray's multicast unit, and its layout estimate meets by 21 ps. Its
       only path into the cell buffer under 0 ps is a packer lane's header
       write through the header's CRC close into a column 0 write queue
       (-37.5 ps, 2 endpoints), which had more than 200 ps in the run
       before on the same column RTL. ``ats_fi_top`` at 1,024 cells
       with its link states registered at the top, the present RTL (commit
       ``f819968``), misses by 212.7 ps in ``make synth-fi`` (layout
       estimate meets by 29 ps), inside the credit scheduler, from the
       stage 3 class register to a flow's live flag in the report. Inside
       units the egress misses by 149.2 ps, the packer by 76.7 ps (a lane's
       idle time compare) and the CSR by 46.7 ps. Between units the VOQ
       scheduler's dequeue request into the buffer manager misses by
       94.0 ps, and the VOQ scheduler's pick class and the top's link state
       registers into the spray's multicast report by 30.1 ps and 25.8 ps.
       No path under 200 ps touches the session unit or the entry
       receiver. A register on the dequeue request meets that path but
       stays out of the RTL while two fabric tests fail with it (see Packet
       lost in a plane flap with the dequeue register). With both registers
       on the units before the session unit's last change, ``make
       synth-fi`` missed by 240.4 ps inside the credit scheduler,
       with the egress at -132.1 ps, the CSR at -91.6 ps and the packer's
       writes into the cell buffer macros at -37.2 ps, the worst path
       between units. An earlier run with both registers missed by 169.7 ps
       (the layout estimate by 32 ps), inside the CSR's VOQ statistics
       (-169.7 ps), from
       ``host_fi_tkeep`` into the packer (-39.5 ps), inside the credit
       scheduler (-26.9 ps) and inside the egress (-1.4 ps). The packer's
       keep check, since rewritten without a carry chain, had more than
       200 ps of slack in the later run. The figures inside kept units move
       by up to 160 ps from run to run. At 32,768 cells, before the cell
       buffer's bank stages, ``make synth-fi`` missed by 858.5 ps inside
       the buffer manager, with the packer's column writes into the cell
       buffer macros at -514.8 ps, and no other pair of units was reached
       in that run's report.
   * - PE top scoreboard across outages
     - A cell or copy queued for an output when its link leaves UP is
       accepted whether it is discarded or sent after the return, and a copy
       whose members were looked up near an outage may be cut short, so the
       scoreboard finds a copy resumed after an outage only when it lacks
       its first cell. ``OUT_REFUSED`` is bounded above by the cells lost
       with a link, which loosens its check for the classes and outputs of
       those cells, except in the plane outage test's last flood, which is
       counted apart.
   * - FI top past the split size
     - ``ats_fi_top.sv`` holds about 710 lines of logic, nearly all of
       them the ports of its units, past the split size of about 600. It
       has not been split.
   * - Buffer manager proof depth
     - The ``bm`` proof holds to a depth of 14, but ``reach_prefetch`` is
       not reached there, so no depth yet reaches a dequeue from the
       prefetched pointers. The reach tasks of the pools and of queue order
       are reached in frame 12.
   * - Small layout margins
     - The layout estimate of ``make synth`` meets the clock by only 5 ps
       in the VOQ buffer manager at 1,024 cells, by 6 ps in the resequencer
       alone and 7 ps in the egress, both at 4,096 cells, and by 17 ps
       in the VOQ scheduler at 1,024 cells. The egress meets by 25.6 ps in
       worst slack, but two runs of the egress sources before its last fixes
       gave -126.0 ps and -24.7 ps, for a reason not found, so a change
       elsewhere can take it past the clock again.
   * - Inner paths of the flat chips
     - The inner paths of the credit scheduler, the egress, the multicast
       allowance, the CSR counters and the entry switch that missed in the
       flat ``make synth`` of both tops at full size were fixed and measured
       in their units alone (timing closure note, Inner paths of the flat
       chips). Neither top has been synthesized flat again since. In the
       egress alone the resequencer paths in that list were not changed:
       the active flow into the loaded flow queue (118.9 ps) and a loaded
       head's link lookup into a node RAM's row select (31.3 ps). The
       egress's worst path, the resequencer's load request through the wake
       arbiter's advance (21.4 ps), gave 115.6 ps before and -159.2 ps in a
       run between the fixes on the same resequencer source, and the
       egress's layout estimate now meets by 2 ps, against 7 ps before.
       The RAM reads without the hold exist only in the macro form, which
       the listed tests do not build. They are simulated in the RAM
       wrapper's test (``common_ram``) and in copies of the credit
       scheduler, egress, resequencer and PE CSR unit tests built with the
       macro models, which no test list holds. The FI CSR testbench does
       not build with the macros, because it reads a flop array of the RAM
       by name. The FI CSR alone at 1,024
       cells meets by 26.7 ps only, in a VOQ counter bank's forward flag
       into its sum. The fabric tests were run on the final RTL only in
       part (ten, among them the statistics and control loss tests), after
       a run of twenty on the RTL before the last entry switch and counter
       bank changes.
   * - Packet lost in a plane flap with the dequeue register
     - A cell can wait thousands of cycles in its VOQ before it is sprayed
       (in ``fabric_plane_flap`` up to 6,481 cycles in the VOQ from FI 0 to
       FI 0 of class 1 and up to 11,353 cycles in the VOQ from FI 0 to FI 1
       of class 4). When such a cell waits in a PE's queue as its plane or
       its output link goes down, the PE drops it and the egress declares
       its packet lost, as the specification allows for cells in a failed
       plane. The host transfer of that packet can end long before the
       4,000 cycles by which a loss window reaches back, so the window rule
       alone refused this loss at seed 1, first with the VOQ scheduler's
       dequeue request registered in the FI top and again after the
       pipelining of both chips. The scoreboard therefore also allows the
       loss of the cells that a PE holds when a link goes down. In every
       test with link faults the PE trace notes, at the first cycle that
       either link model of an FI's link to a plane loses lock, every cell
       that the PE holds for that FI's output link. A whole plane loses
       lock on every link in the same cycle, so every cell its PE holds is
       noted. A noted cell exposes its packets and their stream neighbours,
       as a faulted cell does, when its cycle lies inside a loss window of
       that FI or of every FI. At the end of the test the scoreboard prints
       one line for each window with the number of cells it exposed. The
       window rule itself is unchanged. A cell that enters the PE for that
       output after the lock loss, before the PE's link leaves UP, is not
       noted, so its loss is still refused outside the window rule.
       With the dequeue register ``fabric_mcast_session_fi_reset`` also
       fails at seed 1, on three class 5 packets from FI 2 and FI 3 to FI 1
       sent from cycle 58,426 to 61,521, long after FI 1's reset window. In
       a run with debug prints, every cell of the class 5 flows from FI 2
       and FI 3 to FI 1 sent up to cycle 64,000 arrived at FI 1's links,
       and FI 1 declared no loss and dropped no cell from cycle 46,000 to
       66,000. 33 copies stayed outstanding through both drains, so these
       packets are held in FI 1's egress. That stall has not been traced
       further, and it may be the one behind the known failure of this test
       at seed 2 without the register.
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
   * - Refresh after a flush
     - A flush marks a VOQ that never carried traffic as used, so it joins
       the refresh.
   * - Session answers in the message model
     - The credit protocol's message model sends an answer in the step that
       takes the entry it answers, and loses it when both session entry
       slots toward the peer are taken. An answer that waits for its entry
       slot, or one answer for several entries, is not modelled. The model's
       ends in SYNC send session entries at any time rather than every
       ``REFRESH``, and its liveness checks show only that both sessions
       can come UP again. The bound on the time to come UP and the silence
       of two UP sessions are checked by the session unit tests only
       (``fi_session_answer``, ``fi_session_pair_lost_answer``,
       ``fi_session_pair_slow_refresh``, ``fi_session_pair_random_loss``).
       Because an answer also brings a session in SYNC UP, the model no
       longer needs the second way into UP (any other entry after a session
       entry) for its liveness, so the deliberate bug ``bug_no_entry_up``
       removes the answers as well. With the answers the ``restart`` run
       took 183 s of its 300 s limit on a loaded machine.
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
   * - Source cap and shares
     - A weighted flow held by its own ``SOURCE_CAP`` is passed over, so its
       share of the egress follows the credits its cap lets it hold. The
       reset cap of 264 covers a share of up to 0.59 of a destination with
       54-cell segments, and the weight-4 source of 1:1:2:4 receives its
       half (``fi_credit_dwrr_backlog_cap``). A flow configured for a larger
       share falls short while the pool is the limit that binds, unless
       ``SOURCE_CAP`` is raised as the credit protocol chapter gives. A flow
       whose source keeps its credit unsent holds up to 264 credits until
       ``GRANT_LIFETIME`` returns them, and the other flows of its
       destination share the 88 left in that time, or nothing with six
       links or fewer UP, where the pool is no larger than the cap.
   * - Fairness margin and start-up
     - ``fabric_fairness`` (``make long``, seed 1) meets its target, but
       the second weight-1 source's share of 0.1265 is 0.0010 under the
       limit of 0.1275, about 20 cells, where one 9,216-byte packet is 39
       cells (0.0019 of the window). FI 0's port passes whole packets, so
       a source's share over 20,000 cells can move by up to a packet at
       each edge of the window. The window also opens on cells granted
       before the egress port became the bottleneck. For about the first
       9,000 cycles of traffic the four planes bring FI 0 about 0.48
       cells a cycle, nearly twice the 0.26 that port 0 passes, so the
       pool bounds the grants and the egress fills to about 2,000 cells,
       near ``TOTAL_LIMIT``. In that time the weight-4 source can use
       only the 0.235 cells a cycle that it offers, less than half, and
       the deficit round robin gives the rest to the other sources. The
       4,251 cells granted then went 0.138, 0.138, 0.266 and 0.459 to the
       weights 1, 1, 2 and 4, and the egress passes them first. The first
       4,000-cell block of the window therefore gave 0.1240, 0.1329,
       0.2576 and 0.4854, and the later blocks 0.1241 to 0.1274, 0.2450
       to 0.2577 and 0.4942 to 0.5038. The counts through the warm-up
       come from runs of the same test at seed 1 with
       ``+trace_period=1000`` and ``+trace_period=250``. Run the same
       way, seeds 2 and 3 and the four-state simulator at seed 1 give the
       same shares, and warm-ups of 0 and 15,000 cycles (``+warmup``) at
       seed 1 give 0.1267, 0.1267, 0.2534 and 0.4931, and 0.1262, 0.1236,
       0.2494 and 0.5007. A start-up shortfall of the source on FI 0's
       own port 0 has been seen outside this testbench, 0.1171 over the
       window and 0.0857 in its first block, with the other weight-1 source
       at 0.1333, when that source offered its full rate on a fixed
       schedule and the others more than their shares. It is not
       reproduced here. At seed 1, FI 0's source at full rate with the
       others at 868 per thousand gave 0.1247, 0.1266, 0.2510 and 0.4977
       over the window (0.1241, 0.1336, 0.2516 and 0.4908 in the first
       block) with or without a fixed schedule. Every source at full rate
       gave 0.1266, 0.1255, 0.2494 and 0.4985 (0.1336, 0.1334, 0.2481 and
       0.4849 in the first block), with fixed schedules on every source,
       on FI 0's alone or on none. With the others at 600 or 520 per
       thousand FI 0's source gets more than its share, not less, and the
       weight-4 source misses (see Fairness under Targets). The cause of
       that shortfall is not traced.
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
       layout estimate. ``ats_fi_top`` has been synthesized with the
       change only as a whole (see Timing), and ``ats_pe_top`` only with its units
       kept (see Timing).
   * - PE ingress timing
     - Flat, the synthesis command of ``make pnr`` gave ``ats_pe_ingress``
       at 16 links a worst slack of -64.1 ps, from the multicast
       allowance's wanted set to its committed set. With its units kept,
       ``make synth`` now gives it 56.3 ps, and ``ats_pe_mcast_allow`` is
       laid out alone with a WC setup slack of 336.4 ps. The flat synthesis
       has not been run again.
   * - Allowance change not fully run
     - With multicast allowance on demand, the 16-link PE top and PE core
       tests (``pe_top_*_16``, ``pe_core_16``) have not been run, the 4-link
       ones ran in the four-state simulator only, ``fi_voq_sched_*`` has not
       been run again, and of the fabric's
       multicast tests only ``fabric_mcast`` had run (Verilator) when this
       list was written.
   * - ``pe_buffer_64`` in Verilator
     - Listed for the four-state simulator only. Its Verilator build had
       compiled 25 of the model's 148 files after 22 minutes on a
       machine loaded far beyond its cores, and was not completed, so its
       build time is not known.
   * - PE full-buffer drop at 32 and 64 links
     - At 32 and 64 links the write groups are chosen ``S + 1`` cycles
       ahead (``S`` read stages) by a search that reads open counts a cycle
       older still, so a unicast cell near a full buffer can be dropped
       while a row is free that was promised to another cycle or freed in
       the last ``S + 3`` cycles. The PE chapter's drop rule names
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
       hotspot would take the window's edges out, as would a much longer
       window. The run now also prints each run's worst flow as it fared in
       the other run, and has not been repeated since.
   * - Fabric host model
     - A host sends one idle cycle after every packet unless
       ``+back_to_back=1`` is given, which caps 64-byte packets at about
       half the port rate. Only the 64-byte throughput run sets it.
   * - Proofs
     - Only the spray proofs are full proofs (round robin and the
       plane-queue bound). The credit pool, both buffer managers and the
       resequencer are bounded, and their induction with strengthening
       invariants is open. Property-directed reachability was undecided
       after 1,200 s on the credit harness and on the resequencer harness,
       k-induction of the credit room's class sum, strengthened by the sum
       of its registered releases, was undecided after 600 s in yices,
       bitwuzla and ``abc pdr``, and no invariants of the VOQ lists, the
       free rings or the resequencer's windows have been written. The
       credit proof is bounded at 26 cycles and reaches a grant, but no
       credit end or return of a granted credit. The VOQ buffer manager
       proof is bounded at 14 cycles (see the row on its depth). The
       resequencer proof is bounded at 24 cycles at one FI: it reaches a
       release, a loss and a wait, but not the 34-cycle progress bound,
       which is checked in simulation only (``fi_reseq_harness_random``).
       The PE buffer proof is bounded at 22 cycles, covers unicast cells
       only, and does not reach a second read of one queue or the reuse
       of a freed row. Its extension to multicast reference counts and
       the replication store is open. The reference counts and the rows
       that replication releases unread are checked in simulation only,
       by ``ats_formal_pe_buffer_chk`` in ``pe_buffer_4`` and
       ``pe_buffer_16``, and the store's own entries by no formal checker.
       The planted early splice is caught at its splice
       (``a_splice_linked``), but the read of a link still in its slot
       that it leads to was not reached in frames 0 to 12, and frame 13
       was undecided after about 2,300 s, so the proof does not show that
       consequence. On the loaded build machine the proof
       folders took 2,607 s of one core together, over the aim of 30
       minutes, with the ``bm`` folder at 918 s (Formal proofs of the
       buffers and the credit pool, Results).
   * - Mutants
     - Every row of the table runs in CI, the PE buffer rows 28 and 29
       among them, which ``pe_buffer_4`` kills. Rows 5, 33 and 35, which had
       survived, are killed by tests written for them:
       ``fi_packer_close_stream`` (an idle close held behind a stream of
       one-transfer packets), ``pe_out_sched_phase_hold`` (the buffer not
       ready at phase slots) and ``link_local_count`` (link-local sends
       between refreshes), in Verilator by ``make mutants`` and in the
       simulator on copies with the row applied. No row is waived and no
       row is a known survivor. Rows 13, 16, 17 and 26 are
       proved equivalent by the equivalence checker in every run of ``make
       mutants`` (Verification, Mutants). Rows 13 and 16 are proved at
       ``NUM_FI=4`` only, because at the default size the checker gave no
       answer within a budget of 600 s, and they have not been tried at
       the default size with the present budget of 1,200 s. Row 16 is proved through a view that compares
       the credit entry path's ``taken_wr_data`` only while
       ``taken_wr_valid`` is set. That the grant path reads it only then is
       read off its RTL and is not part of the proof. Row 26's proof took
       401 s on a loaded machine and 76 s in the full run. A proof's limit
       and the checker's own budget are both 1,200 s, and a run that
       reaches the limit fails the step. The earlier reason
       for row 16, that its flag is read only after it is written, was
       wrong, since the reset value reaches ``taken_wr_data`` while
       ``taken_wr_valid`` is low. Rows 1, 2 and 15 were dropped in the past
       when their lines were gone, with no result recorded, and have come
       back as rows 42 to 44 with the same faults on the lines that now do
       their jobs. All three are killed. The first row 30's fault is row 33
       today. Id 30 was given twice, against the table's own rule, and the
       statistics counters' row keeps it.
   * - Fabric build time
     - The fabric is built hierarchically, one library per chip, in 624 to
       788 s of processor time at four planes (Verification, Run time).
       Splitting Verilator's functions did not shorten it. Each library
       still compiles its own copy of the testbench packages, and the
       ``pe_buffer_32`` unit testbench takes 1,072 to 1,176 s to build.
