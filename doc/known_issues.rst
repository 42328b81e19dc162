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
   * - Multicast
     - The PE drops multicast cells and advertises an allowance of zero. The
       group table, replication by reference count, dynamic thresholds and the
       multicast cap are not built. The FI multicast path sends one open
       segment at a time and does not name multicast discards.
   * - New session and restart
     - No FI flushes a peer that was reset, and no unreachable source is
       reclaimed. The credit scheduler has a flush port that nothing drives
       yet. The flag bits of the addressed entries are sent as zero.
   * - Loss declaration from discards
     - The resequencer takes discard notes and ignores them, and the rule that
       every healthy plane's list has moved past a number is not built. Loss
       is declared by the timeout alone.
   * - Statistics
     - Only the link counters and the three chip drop counters exist. The per
       VOQ and per class counters are not built.
   * - ``make coverage`` and ``make pnr``
     - Not wired. A layout trial of the PE at 16 links did not finish macro
       placement in 20 minutes (``doc/design/timing.rst``).

Failing tests kept as known issues
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - Fabric tests on ``tb_fabric`` and ``tb_fabric8``
     - Listed in ``dv/fabric/tests.txt`` with their reasons. In the simulator
       the unused chunks of a cell are unwritten buffer rows, so their value
       and the cell CRC are unknown and the PE drops the cell.
   * - ``fabric_reset_fi_alone``
     - After one FI is reset alone the other flows stall, because the new
       session is not built.
   * - ``fabric_plane_drop_early``
     - A plane lost while the first packets of a flow are sprayed stops that
       flow, because loss is declared by the timeout alone and only below the
       reported next number.
   * - ``fabric_mcast``, ``fabric_mcast_failed_plane``
     - Multicast is not built.

Targets not measured
--------------------

The throughput (97%), fairness (within 2% at 1:1:2:4) and isolation (99% and
1.2 times the latency) targets have tests in ``dv/fabric/long_tests.list`` that
have not been run. The DWRR shares of the credit scheduler were measured at
unit level only (``fi_credit_sched`` test ``dwrr``).

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Hot destination stalls a host port
     - A port whose packet targets a VOQ at its threshold holds ``tready`` low,
       which also holds that port's packets to idle destinations. No
       per-destination stop indication toward the host exists.
   * - VOQ buffer split by port
     - Cell ``c`` belongs to host port ``c`` mod 4, so one busy port can use at
       most a quarter of the buffer, and admission counts spliced cells only.
   * - Egress room for multicast
     - Pause headroom for eight open 54-cell segments needs 1,536 to 1,792
       egress cells. At 1,024 cells multicast beyond the unicast limit is
       dropped and counted.
   * - Refresh interval at full size
     - The reset ``REFRESH`` of 256 cycles cannot be met at 64 FIs: the VOQ
       scheduler needs at least 3,136 cycles for every entry, and the credit
       scheduler 512.
   * - Plane queue bound at four planes
     - With four planes and cells issued every second data slot, a queue can
       exceed N - ceil(N/K). The room check keeps the queue in bounds, so the
       arrival-model test runs at eight planes only.
   * - Timing of the FI units
     - The packer, VOQ buffer manager, VOQ scheduler, spray and resequencer
       miss 450 MHz in synthesis by 245 to 1,573 ps, and the egress cannot be
       synthesized while one of its memories is over 4,096 bits
       (``doc/design/timing.rst``).
   * - Link refresh and error window
     - Link-local entries are resent by a fixed rotation, not by
       ``REFRESH``, and the CRC error window opens at the first error instead
       of sliding.
   * - PE buffer full above eight links
     - A unicast cell can be dropped while another part of the buffer still
       has a free row.
   * - Packet drop counter
     - ``PKT_DROP`` counts one drop when two host ports drop a packet in the
       same cycle.
   * - Credit ends after a flush
     - After a source is flushed, the egress must send no credit end for cells
       of the old session. The specification does not state this yet.
   * - Proofs
     - The buffer manager, PE buffer and credit pool proofs are bounded
       (``doc/design/formal.rst``), and the resequencer has no proof.
   * - Mutants
     - The table is drawn, but ``make mutants`` is not part of CI and has not
       been run in full. It has 19 control rows and 11 data rows, because a
       unit with an odd share draws the extra row from control logic.
   * - Elaboration findings in the FI units
     - The synthesis tool's elaboration check reports array reads whose index
       range passes the array's length and functions that read signals other
       than their arguments, in the VOQ scheduler, spray, resequencer and
       egress. ``make elab`` prints them without failing, because they are not
       latches, loops, undriven or multiply driven nets.
   * - CI time
     - The fabric testbench takes many minutes to build in Verilator, so CI
       runs well past its ten-minute aim (32 minutes on eight cores in a
       clean clone). The eight-plane fabric build takes longer than the runner's
       30-minute build limit and is listed as a known issue.
