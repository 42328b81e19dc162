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
     - Credit model with entry loss (``make model``). Fabric test
       ``fabric_corrupt_straddle``, in both simulators. A fabric run that
       corrupts control beats at a set rate under full load is not written.
   * - DR-2
     - FI S resets while its flow to D is at sequence 1,500. S restarts at 0,
       D drops its cells as late and never returns their credit, and after 352
       such cells D grants to nobody.
     - critical
     - New-session handshake: peers flush the source, reclaim its credit,
       restart their numbering toward it and wait out a quiet time.
     - Credit model with restart (``make model``). Fabric tests
       ``fabric_reset_fi_alone`` and ``fabric_fi_double_reset``: fail, listed
       as known issues, because the new session is not built in the RTL.
   * - DR-3
     - Five sources send 9,216-byte multicast packets to groups that include
       D. Cells interleave at the PE output, D pauses with no packet complete,
       and the pause spreads to every PE input.
     - critical
     - A PE output sends one multicast segment at a time and honours pause
       only between segments. The egress reserves room for one open segment
       per plane and counts complete packets only. The PE admits a segment
       only against a whole-segment allowance.
     - Unit test ``pe_out_sched`` (assertions ``a_segment_whole`` and
       ``a_pause_at_boundary``). Fabric test ``fabric_mcast_slow_member``:
       written, known issue, because the PE multicast datapath is not built.
   * - DR-4
     - Granted class-0 cells wait behind a strict-priority burst, or every
       link of D is down for longer than the loss timeout. D reclaims the
       credit as lost and grants it again, then the old cells arrive.
     - critical
     - Sources report their next sequence number and return grants unused
       for the grant lifetime. Loss is declared only below the reported
       number. Conservation counts returned credit.
     - Credit model (``make model``). Fabric tests: not written yet.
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
       the number).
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
       reassembly timeout). Fabric test: not passing, because the PE
       multicast datapath is not built.
   * - DR-9
     - One request beat per destination per interval cannot serve both the
       fairness test and a 64-FI mesh, and PE control queues grow without
       bound.
     - major
     - Control beats carry four addressed entries, cumulative counts let one
       entry request any amount, and the PE switches entries per output.
     - Unit tests ``pe_entry_switch_16`` and ``pe_entry_switch_64``.
       Control-slot use in the fabric runs is not measured yet.
   * - DR-10
     - A credit held until its cell leaves for a host port lives about 470
       cycles at 95% load, above the 382 cycles that 352 credits cover.
     - major
     - A credit ends when its cell is written into the egress buffer, and a
       second limit on credits outstanding plus egress unicast occupancy
       follows the drain rate.
     - Throughput run: not valid yet, because the four-plane fabric carries
       half the offered load and the eight-plane build does not fit the
       build limit (``doc/known_issues.rst``).
   * - DR-11
     - A per-source multicast number checked across segments made a cell
       look old after 2,048 multicast cells to other groups, and it was
       dropped in a healthy fabric.
     - major
     - Order is checked only within a segment. A plane map change advances a
       2-bit epoch, and only older-epoch cells are dropped.
     - Unit test ``fi_reseq_mcast`` (epoch drop, gaps of up to 3,000 numbers
       between segments, with wraps, never wait). Fabric test: not passing,
       because the PE multicast datapath is not built.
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
       ``fabric_mcast_fi_off``: written, known issue.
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
     - Credit model (``make model``). Fabric test ``fabric_fi_power_off``:
       written, known issue, because the reclaim is not built in the RTL.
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
     - Unit test ``fi_voq_bm_stop`` (every stop bit against a model) and
       fabric test ``fabric_stop_ignored`` (``tready`` as the last resort,
       nothing lost). The shared buffer is not built yet, so
       ``fi_ingress_shared``, ``fabric_voq_port_share`` and
       ``fabric_stop_honoured`` are known issues.
   * - R2-6
     - With unicast holding 512 cells, eight planes each deliver a 39-cell
       multicast segment that completes only at its end, then start another,
       and 1,136 cells meet a 1,024-cell buffer.
     - critical
     - A 2,048-cell egress. A total multicast threshold counts open segments
       and pauses every multicast class, with room above it for two 54-cell
       segments per plane plus the pause delay (512 + 576 + 864 + 96 cells).
     - Unit test ``fi_egress_mcast_pause`` (pause and release at each
       threshold). Fabric test ``fabric_mcast_egress_stall``: written, known
       issue, because the PE multicast datapath is not built.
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
       assertion under full-rate permutations. The 16-link PE went from
       1,623,231 to 1,143,081 cells in ``make synth``.
   * - L-3
     - The reset refresh interval of 256 cycles could not be met at 64 FIs:
       the VOQ scheduler needs 3,136 cycles for every entry and the credit
       scheduler 512.
     - major
     - Changed entries go first, refresh passes start every half interval,
       and the reset interval is one that the design meets at full size.
     - Unit tests ``fi_voq_sched_refresh_full`` (every entry resent within
       8,589 cycles at 64 FIs) and ``fi_credit_refresh_full_1024``. The reset
       value is still 256 and ``fi_credit_refresh_full_256`` fails (known
       issue).
