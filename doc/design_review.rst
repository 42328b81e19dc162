Design review
=============

The plan was reviewed before any design work by reviewers who had no part in
it and were given only the requirements and the plan. Each finding below comes
with the case that fails, and the plan and this specification carry the fix. A
second reading of the plan against the requirements added the findings marked
R2. The changes made to the plan after the first landing, found from the
landed RTL and its synthesis figures, are marked L. The last column names the
test or run that covers the finding, or says plainly that it does not exist
yet or does not pass.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Control sent once as state changes. One lost request, grant, resume or
       reachability beat leaves a queue unrequested, a grant unusable, a class
       paused everywhere, or a destination sprayed onto a dead plane.
     - critical
     - Every entry carries an absolute or cumulative value and is refreshed,
       changed entries first. Receivers act on differences and ignore stale
       values. PE entry queues may drop.
     - Credit model with entry loss (``make model``). Fabric tests
       ``fabric_corrupt_straddle`` and ``fabric_control_loss`` (2,957 control
       beats corrupted under full load, every copy delivered), in both
       simulators.
   * - DR-2
     - FI S resets while its flow to D is at sequence 1,500. S restarts at 0,
       D drops its cells as late and never returns their credit, and after 352
       such cells D grants to nobody.
     - critical
     - New-session handshake: peers flush the source, reclaim its credit,
       restart their numbering toward it and wait out a quiet time.
     - Credit model with restart (``make model``). Unit tests
       ``fi_session_*``, ``fi_entry_session``, ``fi_voq_sched_flush`` and
       ``fi_egress_flush``, in both simulators. Fabric tests
       ``fabric_reset_fi_alone`` (both simulators), ``fabric_fi_double_reset``
       and ``fabric_pe_reset_in_restart`` (Verilator). Counterexample tests
       ``fabric_cex_double_restart`` and ``fabric_cex_reset_hold_down``, in
       both simulators.
   * - DR-3
     - Five sources send 9,216-byte multicast packets to groups that include
       D. Cells interleave at the PE output, D pauses with no packet complete,
       and the pause spreads to every PE input.
     - critical
     - A PE output sends one multicast segment at a time and honours pause
       only between segments. The egress reserves room for one open segment
       per plane and counts complete packets only. The PE admits a segment
       only against a whole-segment allowance.
     - Unit tests ``pe_out_sched`` (assertions ``a_segment_whole`` and
       ``a_pause_at_boundary``, and a pause inside a segment), ``pe_mcast``
       and the multicast scenarios of ``pe_buffer_4``, and PE top tests
       ``pe_top_mcast_pause_4``, ``pe_top_mcast_pause_16`` and
       ``pe_top_mcast_no_allow_4``, in both simulators. Fabric test
       ``fabric_mcast_slow_member``: known issue, three of 954 copies to the
       slow member are not delivered (``doc/known_issues.rst``).
   * - DR-4
     - Granted class-0 cells wait behind a strict-priority burst, or every
       link of D is down for longer than the loss timeout. D reclaims the
       credit as lost and grants it again, then the old cells arrive.
     - critical
     - Sources report their next sequence number and return grants unused
       for the grant lifetime. Loss is declared only below the reported
       number. Conservation counts returned credit.
     - Credit model (``make model``). Fabric tests ``fabric_strict_hold``
       (granted cells held 13,516 cycles behind strict traffic, 585 credits
       returned unused, nothing declared lost), ``fabric_dest_down``
       (every link of one FI down for 8,192 cycles, only allowed losses) and
       ``fabric_cex_reclaim_restart`` (reclaim timed from the second
       outage), in both simulators.
   * - DR-5
     - A FIFO of (flow, deadline) pairs fires for an earlier block three
       cycles after a new block on cell 900 and declares it lost, two cycles
       before it arrives.
     - critical
     - Each flow records the number it is blocked on and when. A sweep
       declares loss only when that same number has been blocked for the
       timeout.
     - Unit tests ``fi_reseq_loss``, ``fi_reseq_discard``,
       ``fi_reseq_lists`` and ``fi_egress_loss`` (declaration by the
       timeout, by a discard entry and when every plane's list has passed
       the number), ``fi_reseq_all_wide`` and ``fi_reseq_harness_random``
       (delivery bound at full load), and fabric tests
       ``fabric_cex_block_timer`` and ``fabric_cex_block_timer_late``, in
       both simulators.
   * - DR-6
     - One open cell per host port closes at every change of destination. At
       uniform random destinations, 64-byte packets use 27% of a cell.
     - critical
     - One open cell per host port and queue in the cell buffer, 16-byte
       packing, and a cell row of sixteen 128-bit columns so partial cells
       need no read-modify-write.
     - Unit tests ``fi_ingress_small`` and ``fi_packer_small``, 64-byte
       packets to random destinations.
   * - DR-7
     - Cells queued for a dead link were sprayed again behind later cells.
       The egress waited a full timeout per cell and then declared intact
       cells lost.
     - critical
     - Cells queued for a dead link are discarded and named in discard
       entries, never sprayed again, so per-plane order always holds.
     - Unit tests ``fi_spray_link_down``, ``fi_spray8_link_down`` and
       ``fi_reseq_discard``. Fabric test ``fabric_plane_drop_mid_packet``,
       in both simulators.
   * - DR-8
     - A lost multicast cell carrying packet A's tail and packet B's head
       joins A's head to B's tail, and a lost last cell holds its class
       forever.
     - critical
     - Multicast cells of a segment carry consecutive numbers, a broken
       segment is discarded, and a reassembly timeout frees a segment whose
       tail never comes.
     - Unit tests ``fi_egress_loss`` (unicast and lost middle cells of a
       multicast segment) and ``fi_reseq_mcast`` (broken segments and the
       reassembly timeout). Fabric tests ``fabric_mcast`` and
       ``fabric_mcast_failed_plane`` pass in both simulators.
   * - DR-9
     - One request beat per destination per interval cannot serve both the
       fairness test and a 64-FI mesh, and PE control queues grow without
       bound.
     - major
     - Control beats carry four addressed entries, cumulative counts let one
       entry request any amount, and the PE switches entries per output.
     - Unit tests ``pe_entry_switch_16`` and ``pe_entry_switch_64``.
       Control-slot use measured in ``fabric_throughput`` at eight planes
       (``make long``): 0.570 addressed entries per control-slot beat from
       FI to PE and 0.580 from PE to FI, out of 3, with no entry dropped.
   * - DR-10
     - A credit held until its cell leaves for a host port lives about 470
       cycles at 95% load, above the 382 cycles that 352 credits cover.
     - major
     - A credit ends when its cell is written into the egress buffer, and a
       second limit on credits outstanding plus egress unicast occupancy
       follows the drain rate.
     - Throughput run ``fabric_throughput`` at eight planes (``make
       long``): 0.8935 of offered bytes, below the 97% target
       (``doc/known_issues.rst``). The credit lifetime is not seen at the
       ports and is not reported. Fabric test ``fabric_cex_whole_segment``
       (every grant stops at a segment end under a full limit), in both
       simulators.
   * - DR-11
     - A per-source multicast number checked across segments made a cell
       look old after 2,048 multicast cells to other groups, and it was
       dropped in a healthy fabric.
     - major
     - Order is checked only within a segment. A plane map change advances a
       2-bit epoch, and only older-epoch cells are dropped.
     - Unit test ``fi_reseq_mcast`` (epoch drop, gaps of up to 3,000 numbers
       between segments, with wraps, never wait). Fabric tests
       ``fabric_mcast`` and ``fabric_mcast_groups`` pass.
   * - DR-12
     - A slow host port at D holds D's class limit, so another port of D
       carrying a different source's flow gets a quarter of its rate.
     - major
     - The four host ports of an FI are one destination. A flow's egress port
       comes from a map of its source port, and the specification says that a
       stalled port slows its own FI's class for every sender.
     - Isolation run (``make long``): the other flows kept all of their
       offered bytes, but the latency target is missed.
   * - R2-1
     - One absent FI has its link down at every PE, so no plane has every
       output up and no FI can send any multicast.
     - major
     - Multicast plane choice ignores outputs toward FIs that no plane
       reaches.
     - Unit tests ``fi_spray_mcast`` and ``fi_spray8_mcast``. Fabric test
       ``fabric_mcast_fi_off`` passes in Verilator.
   * - R2-2
     - Requests carry only cumulative cells, so the destination cannot tell
       where segments end. A jump of 390 cells exceeds the pool if granted as
       one, and splitting it lets 64 partial packets fill the egress limit.
     - critical
     - Requests advance in whole steps of segments, and a request entry
       carries the end of the oldest outstanding step as well as the total.
       The destination grants only up to one of the two.
     - Credit model (``make model``). Unit tests ``fi_voq_sched_random`` and
       ``fi_credit_random`` (grants only on step ends).
   * - R2-3
     - An FI that dies holding granted credit never returns it, and its cells
       are never below its reported next number, so the credit is never
       reclaimed.
     - major
     - A source unreachable on every plane for longer than the quiet time is
       reclaimed, and both sides must start a new session before traffic
       resumes.
     - Credit model (``make model``). Unit test ``fi_session_reclaim``
       (the timer restarts when the peer is reachable again). Fabric test
       ``fabric_fi_power_off`` passes in Verilator.
   * - R2-4
     - With plane 7 unable to reach destinations 0 to 7, a source sending
       only to them still issues 32 cells a frame onto seven planes, and the
       plane queues pass their bound.
     - critical
     - The scheduler issues a cell only when the plane that its destination's
       allocator picks next has room.
     - Unit tests ``fi_voq_sched_room`` and ``fi_spray8_bound``.
   * - R2-5
     - A host port sends to a hot FI and an idle FI alternately. Once the hot
       VOQ reaches its threshold, ``tready`` stops the port and the idle
       destination falls to the hot rate.
     - major
     - One shared cell buffer, and a stop vector toward the hosts with one
       bit per queue, raised below the admission limit by a margin for the
       host's reaction time and lowered with hysteresis. ``tready`` low is
       the last resort.
     - Unit tests ``fi_voq_bm_stop`` (every stop bit against a model) and
       ``fi_ingress_shared`` (one port fills more than a quarter of the
       buffer). Fabric tests ``fabric_stop_honoured`` (the idle flow kept
       0.9975 of its rate with ``tready`` never low),
       ``fabric_voq_port_share`` and ``fabric_stop_ignored`` (``tready`` as
       the last resort, nothing lost). The isolation target itself is
       missed (``doc/known_issues.rst``).
   * - R2-6
     - With unicast holding 512 cells, eight planes each deliver a 39-cell
       multicast segment that completes only at its end, then start another,
       and 1,136 cells meet a 1,024-cell buffer.
     - critical
     - A 2,048-cell egress. A total multicast threshold counts open segments
       and pauses every multicast class, with room above it for two 54-cell
       segments per plane plus the pause delay (512 + 576 + 864 + 96 cells).
     - Unit test ``fi_egress_mcast_pause`` (pause and release at each
       threshold). Fabric test ``fabric_mcast_egress_stall`` (39-cell and
       54-cell segments from every plane with every egress port stalled), in
       Verilator.
   * - L-1
     - Every link transmitter and receiver held two whole cells, because the
       cell CRC sat in the header and was computed again at every hop: about
       six cells of flops per PE link and a cell time of latency per store.
     - major
     - The cell CRC is end to end. The FI forms it while it fills the cell,
       with the fields stamped later folded in by their XOR terms. Receivers
       write beats as they arrive and link a cell only after its check, and
       no link holds a cell store.
     - Unit tests ``link_stream``, ``link_cells``, ``link_framing``, the
       packer's and spray's CRC checks against a bytewise model, and every
       fabric test, now in both simulators. ``ats_link`` went from 43,306 to
       17,836 cells in ``make synth``.
   * - L-2
     - Every PE output chose among every group's eight slices, so the read
       network grew with the square of the link count: half of the 16-link
       PE, and about eight million 256-bit inputs at 64 links.
     - major
     - Output ``p + 8j`` reads through read lane ``j``, one read start per
       lane per cycle, with a two-cell prefetch per output, so the network
       has ``NUM_LINKS/8`` x 8 x groups inputs.
     - Unit tests ``pe_buffer_4`` and ``pe_buffer_16`` with the no-idle-slot
       assertion under full-rate permutations, and ``pe_buffer_32`` with the
       read choice in stages of two lanes. The 16-link PE went from
       1,623,231 to 1,143,081 cells in ``make synth`` (before multicast).
   * - L-3
     - The reset refresh interval of 256 cycles could not be met at 64 FIs:
       the VOQ scheduler needs 3,136 cycles for every entry and the credit
       scheduler 512.
     - major
     - Changed entries go first, each sweep is paced over 7/8 of the
       interval, the hub gives the VOQ scheduler two turns in three, a
       control slot carries four addressed entries unless a link-local entry
       is due, and ``REFRESH`` resets to 4,096, with the loss timeout and the
       grant lifetime derived from it.
     - Unit tests ``fi_voq_sched_refresh_full`` (longest gap between sends
       3,588 cycles at 64 FIs) and ``fi_credit_refresh_full_4096`` (3,595
       cycles). At three entries per beat ``fi_voq_sched_refresh_full_three``
       is a known issue.
   * - L3-1
     - A flow waiting for class or total room held the credit scheduler's
       weighted round, so every weighted class of its destination stopped.
       Passing over every blocked flow instead starves a 39-cell segment
       behind 16-cell ones, because the room never grows past 17.
     - critical
     - A flow blocked by its own cap or a static limit is passed over and
       keeps a bounded deficit. A flow short of its class room holds only
       its class, and one short of the pool or total room holds the
       destination, until its segment fits. A parked flow is woken by the
       event that frees it or by a change of the limits, and the round no
       longer waits for a capped flow. Because a capped flow's rate is bound
       by its credits outstanding, ``SOURCE_CAP`` resets to 264, which
       covers a flow's share of the pool plus its longest segment for shares
       up to 0.59 (credit protocol chapter, Grants).
     - Unit tests ``fi_credit_cap_beside``, ``fi_credit_class_block``,
       ``fi_credit_total_mix``, ``fi_credit_dwrr_capped``,
       ``fi_credit_limit_wake``, ``fi_credit_cap_hold`` and
       ``fi_credit_dwrr_backlog_cap`` (1:1:2:4 with 39-cell segments at the
       reset pool and cap, in both simulators). Isolation runs
       ``fabric_isolation_mixed`` and ``fabric_isolation`` and fairness run
       ``fabric_fairness`` (``make long``), which have not been run on this
       design.
   * - L3-2
     - Unicast room in the egress was 512 cells of credit outstanding plus
       cells held, and destinations stopped granting with about 200 of 352
       credits out while the host ports drained unevenly: throughput 0.8935.
     - major
     - A 4,096-cell egress at every size. ``TOTAL_LIMIT`` and
       ``CLASS_LIMIT0`` to ``7`` reset to 2,048, and multicast keeps its
       reserve above ``MCAST_TOTAL_PAUSE`` (2,048 + 1,024 + 864 + 96 + 32 +
       32 cells, the budget of the egress chapter).
     - Unit tests ``fi_egress_capacity`` (3,925 unicast cells held with no
       drop, and the multicast cap), ``fi_egress_reserve`` and
       ``fi_egress_reserve_wide``, with the egress checker's capacity
       assertions. The throughput run ``fabric_throughput`` at eight planes
       (``make long``) has not been repeated with the new limits.
   * - L3-3
     - PE multicast allowance went to every UP link whether or not its FI
       sent multicast: a 16-link source waited about 51,000 cycles for a
       window, and a lost first cell cost its link allowance until the link
       left UP.
     - critical
     - Allowance on demand: each FI link reports cumulative multicast cells
       wanted and sent in its PAUSE entry, the PE grants up to 127 cells of
       whole waiting segments in turn among the links that want, and takes
       the FI's sent count as arrived two frames after it comes, so a lost
       cell or entry only delays. The multicast cap resets to
       ``PE_CELLS * 5 / 16 - NUM_LINKS - 16`` (1,200 at full size).
     - Unit test ``pe_mcast`` (grants only to wanting links and in turn, a
       lost first cell, lost counts, cells lost inside segments, a cap below
       127, each with the allowance back at zero after) and
       ``pe_mcast_wait_64`` (at 64 links: at most 63 grants to other links
       before a link's own, against 126, and 63 cycles with room, against
       129), spray tests ``fi_spray_mcast`` and ``fi_spray8_mcast``. Fabric
       tests ``fabric_mcast_session_fi_reset``, ``_pe_reset`` and
       ``_link_down`` are known issues.
   * - L3-4
     - An FI resets after 30 cells of a 54-cell segment: the PE keeps the
       partial segment and its allowance, and the new session's counts
       start at zero against the old totals.
     - critical
     - The counts belong to the link session (link UP and the peer's HELLO
       UP). Out of session the PE closes the link's open segment and takes
       its allowance back, both ends hold every count at zero, and a
       segment's first cell ends any partial segment on its link.
     - Unit test ``pe_mcast`` (a link down inside a segment: close marker,
       ALLOW total back to zero, allowance back at zero, grants again after
       the link returns) and ``link_pause_beat`` (counts read zero while
       DOWN). Fabric tests ``fabric_mcast_session_fi_reset``, ``_pe_reset``
       and ``_link_down`` reset an FI, reset a PE and take a link down in
       the middle of a segment, and are known issues.
   * - L3-5
     - With single-cell segments above eight links, replication at one
       output per cycle fell behind and admitted segments were dropped as
       room errors.
     - critical
     - A segment is enqueued on every member output in one cycle, so
       replication takes one segment per cycle. The store of segments
       waiting for replication is sized from the multicast cap, and no
       admitted segment is dropped.
     - Unit tests ``pe_replicate_4`` and ``pe_replicate_64``: single-cell
       segments on every input at the cap, fan-out 1, 2, 8 and every
       output, one segment per cycle measured over 2,000 cycles at 64 links,
       every admitted segment replicated, and the checker's assertion that
       the store never runs short of room. The fabric testbench has four
       links per PE, so no fabric test covers this case.
   * - L3-6
     - A paused member held segments of its groups until the plane's cap was
       reached, and other groups stopped for as long as it stayed paused.
     - critical
     - Replication applies the per-output, per-class multicast threshold. A
       member over it is left out of the segment and the copy is counted as
       refused, and a segment that every member refuses has its rows freed.
     - Unit tests ``pe_replicate_4`` and ``pe_replicate_64`` (a member held
       paused loses copies counted as refused, no copy is refused under its
       threshold or taken over it, and the other members receive every
       copy). Fabric test ``fabric_mcast_slow_member`` (copies missing only
       at the slow member and equal to the PEs' ``OUT_REFUSED``).
   * - L3-7
     - 2,816 unicast cells plus a 1,280-cell multicast cap fill 4,096
       exactly, and with one plane failed each destination's 352 credits
       spread over seven planes, so unicast cells are dropped.
     - critical
     - The pool is ``CREDIT_POOL`` (44) cells per own plane link that is UP,
       352 with eight. Credit outstanding above a shrunken pool is not
       reclaimed, and no grant is made until it falls below. The multicast
       cap leaves the write pipeline's rows. ``SOURCE_CAP`` is fixed, and a
       flow's need shrinks with the pool, so the reset cap covers the same
       shares with fewer links UP.
     - Unit test ``fi_credit_pool_links`` (the pool down and up with the
       links, and credit above a shrunken pool left to end) and
       ``fi_credit_limit_wake`` (a link that comes UP). Fabric test
       ``fabric_mcast_cap_plane_fail`` (no ``OUT_FULL_DROP`` in any PE) is a
       known issue for four packets its scoreboard finds lost. No test
       measures the shares under the reset cap with fewer links UP.
   * - L3-8
     - One VOQ offered 0.93 cells per cycle. With the next-cell table in
       macros each pointer step takes a table read, so the queue runs at one
       cell per read latency whatever is held in flops ahead of its head.
     - major
     - Each queue and each pending chain is two interleaved sub-lists (cell
       ``i`` on sub-list ``i`` mod 2). Dequeues of one queue alternate
       sub-lists, and a splice joins a segment's two sub-chains onto the
       queue's, rotated by the queue's cell count. The next-cell and
       segment-link tables are macros at 32,768 cells.
     - Unit test ``fi_voq_bm_full_stream`` in Verilator, at 32,768 cells and
       520 queues: one VOQ dequeued back to back for 24,576 cycles at one
       cell per cycle. ``fi_voq_bm_full_interleave`` (every queue in turn),
       ``fi_voq_bm_backtoback`` (splice and dequeue of one queue in one
       cycle). ``make synth`` of ``ats_fi_voq_bm`` at 32,768 cells does not
       meet 450 MHz, and ``reach_prefetch`` of the ``bm`` proof is not
       reached at its depth of 14 (see the known issues).
   * - L3-9
     - The PE's earlier read stage always won a group conflict, so at 64
       links outputs choosing last idled up to 96 cycles against the 50
       allowed.
     - major
     - An output whose group was taken three cycles claims it, and the lanes
       of earlier stages keep off a claimed group, so the winner moves to
       the lane that waited. At 32 and 64 links the write groups are chosen
       ``S + 1`` cycles ahead and the reads keep off them.
     - Unit tests ``pe_buffer_32`` and ``pe_buffer_64`` (permutations by 1
       and 9 at full rate with the idle-slot check, all inputs to one
       output), in the four-state simulator. ``make synth`` of the PE at 32
       and 64 links is listed in the known issues.
   * - L3-10
     - A lost pause entry was sent again only at the refresh interval,
       thousands of cycles at full size, far beyond the egress's multicast
       reserve.
     - major
     - An FI puts PAUSE into every control-slot beat while a class is
       paused and into the three after a change, so a lost beat delays a
       pause by one frame. The egress reserve covers one lost beat, and
       ``SEG_LEN`` refuses a length whose segments the reserve does not
       cover.
     - Unit tests ``link_pause_beat`` (the first beat after each of twelve
       changes lost, arrival within 74 cycles against 83),
       ``fi_egress_reserve_wide`` (eight planes of 54-cell segments, 132
       cycles of pause delay and lost beat, no drop for room) and
       ``fi_egress_seglen`` (the refusal against the testbench's model).
       Fabric test ``fabric_mcast_stall_control_loss`` (1,945 control beats
       corrupted, no multicast cell dropped at any egress).
