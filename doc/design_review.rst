Design review
=============

The plan was reviewed before any design work by reviewers who had no part in
it and were given only the requirements and the plan. Each finding below comes
with the case that fails, and the plan and this specification carry the fix. A
second reading of the plan against the requirements added the findings marked
R2. The last column names the test or run that covers the finding, or says
plainly that it does not exist yet.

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
       ``fabric_corrupt_straddle``: written, listed as a known issue.
   * - DR-2
     - FI S resets while its flow to D is at sequence 1,500. S restarts at 0,
       D drops its cells as late and never returns their credit, and after 352
       such cells D grants to nobody.
     - critical
     - New-session handshake: peers flush the source, reclaim its credit,
       restart their numbering toward it and wait out a quiet time.
     - Credit model with restart (``make model``). Fabric test
       ``fabric_reset_fi_alone``: fails, listed as a known issue, because the
       new session is not built in the RTL.
   * - DR-3
     - Five sources send 9,216-byte multicast packets to groups that include
       D. Cells interleave at the PE output, D pauses with no packet complete,
       and the pause spreads to every PE input.
     - critical
     - A PE output sends one multicast segment at a time and honours pause
       only between segments. The egress reserves room for one open segment
       per plane and counts complete packets only. The PE admits a segment
       only against a whole-segment allowance.
     - Multicast is not built yet.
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
     - Unit test ``fi_egress_loss`` (declaration by the timeout). Discard
       and plane-passed rules are not built.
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
     - Unit tests ``fi_spray_link_down`` and ``fi_spray8_link_down``. Fabric
       test ``fabric_plane_drop_mid_packet``: known issue.
   * - DR-8
     - A lost multicast cell carrying packet A's tail and packet B's head
       joins A's head to B's tail, and a lost last cell holds its class
       forever.
     - critical
     - Multicast cells of a segment carry consecutive numbers, a broken
       segment is discarded, and a reassembly timeout frees a segment whose
       tail never comes.
     - Unit test ``fi_egress_loss`` (unicast). Multicast is not built yet.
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
     - Throughput run: not run yet.
   * - DR-11
     - A per-source multicast number checked across segments made a cell
       look old after 2,048 multicast cells to other groups, and it was
       dropped in a healthy fabric.
     - major
     - Order is checked only within a segment. A plane map change advances a
       2-bit epoch, and only older-epoch cells are dropped.
     - Multicast is not built yet.
   * - DR-12
     - A slow host port at D holds D's class limit, so another port of D
       carrying a different source's flow gets a quarter of its rate.
     - major
     - The four host ports of an FI are one destination. A flow's egress port
       comes from a map of its source port, and the specification says that a
       stalled port slows its own FI's class for every sender.
     - Isolation run: not run yet.
   * - R2-1
     - One absent FI has its link down at every PE, so no plane has every
       output up and no FI can send any multicast.
     - major
     - Multicast plane choice ignores outputs toward FIs that no plane
       reaches.
     - Multicast is not built yet.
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
     - Credit model (``make model``). RTL not built yet.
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
     - Not fixed in this release. Admission stops only the port whose packet
       targets a full queue, and a per-destination stop
       indication toward the host is listed as a known issue.
     - Isolation run: not run yet.
   * - R2-6
     - With unicast holding 512 cells, eight planes each deliver a 39-cell
       multicast segment that completes only at its end, then start another,
       and 1,136 cells meet a 1,024-cell buffer.
     - critical
     - A total multicast threshold counts open segments and pauses every
       multicast class, with room above it for the segments in flight.
     - Multicast is not built yet.
