Verification
============

The fabric is verified at its ports. The fabric testbench builds a small
fabric of four FIs and four PEs, drives it from host models and APB masters,
carries every plane link through a link model, and compares every packet that
leaves a host port with a transaction-level model written from the interface
specification. The model and the tests were written from the specification
alone, without reading the RTL. Unit testbenches for the hardest units sit
under ``dv/unit`` and are listed in their own ``tests.txt`` files.

Fabric testbench
----------------

The testbench is a set of plain SystemVerilog classes driven by tasks. It runs
in Verilator (``--binary --timing --assert``) and in the simulator.

.. list-table::
   :header-rows: 1

   * - Part
     - Files
     - What it does
   * - Fabric top
     - ``dv/fabric/tb_fabric.sv``, ``ats_fabric_fi_chip.sv``,
       ``ats_fabric_pe_chip.sv``
     - Four ``ats_fi_top`` (``NUM_FI`` 4, ``NUM_PLANES`` 4, ``VOQ_CELLS``
       1,024, ``EGRESS_CELLS`` 4,096) and four ``ats_pe_top``
       (``NUM_LINKS`` 4, ``PE_CELLS`` 256), each inside a shell without
       parameters. Plane link ``p`` of FI ``n`` reaches link ``n`` of PE
       ``p`` through a link model. ``dv/fabric/fabric8.f`` builds the same
       top at eight planes (``ATS_FABRIC_PLANES``). The FI's
       ``fi_host_stop`` output reaches the host models when
       ``ATS_FI_HOST_STOP`` is defined, as ``dv/fabric/fabric.f`` does.
       Without the define the hosts see every stop bit low.
   * - Host models
     - ``ats_fabric_bfm_pkg.sv``
     - An AXI4-Stream source per FI host port sends packets of a given size,
       destination, class and cast, with idle gaps and an offered rate in
       transfers per thousand cycles (868 is 200 Gb/s on a 512-bit port at
       450 MHz). A source either ignores the stop vector or honours it
       after a set reaction time, holding back only the packets whose
       destination and class bit it sees set while later packets to other
       queues go ahead. For the target runs a source offers on a fixed
       schedule whether or not the port takes its packets, keeps them until
       it does and then sends at up to one transfer a cycle. A packet can
       carry idle schedule time ahead of it, which a pattern uses to leave
       out packets it has drawn without moving the others. An AXI4-Stream
       sink per egress port drives ``tready`` always, never, at random or in
       an on-off pattern, and counts the bytes of every transfer by the
       source port in its ``tuser``.
   * - APB masters
     - ``ats_fabric_bfm_pkg.sv``
     - One per chip, with read, write, compare, poll and table tasks on the
       register map.
   * - Link models
     - ``ats_fabric_bfm_pkg.sv``
     - One per direction of every plane link. A beat takes 16 cycles by
       default. Knobs drop or corrupt the next cells or control beats, corrupt
       the next cell holding one packet's tail and the next one's head, drop
       the cell with a given sequence number, corrupt one control beat in
       every ``n``, and hold lock low (with no beats) over one or more
       windows of cycles, which takes a link down and up. A cell rule
       drops or holds the first unicast cell that matches a source, a
       destination, a class, a sequence number or a packet id, and one rule
       given to several lanes acts once. A held cell goes back on the line
       its hold time later than it would have left, in idle beats at a frame
       residue where the sender has started cells, so the far end still
       sees the sender's phase, and with ``follow`` the later cells of its
       flow on that lane wait behind it. The session entries of one FI can
       be taken out of its control beats and put into an empty entry of a
       later beat once a delay has passed. A session entry rule takes the
       session entries of one FI to another whose ``ACK`` flag has a given
       value out of the control beats, for a window of cycles or for good,
       and one rule given to several lanes shares its window. A test can
       also put cells that it built into idle slots of a lane, with the
       framing of a real cell. Every cell a knob touches is
       recorded. The models also count cells by class and the entries of
       every control beat, by cycle within the 33-cycle frame, and record
       the session entries and flag-free addressed entries per sender and
       receiver FI, the first HELLO that shows the link out of DOWN after a
       mark, and the intact unicast cells they pass on per destination.
   * - Reference model and scoreboard
     - ``ats_fabric_sb_pkg.sv``
     - Decides for each packet a host sent whether it is dropped at the host
       port, and otherwise which FIs and egress ports deliver it with which
       ``tuser``. The scoreboard checks every delivered packet's bytes,
       ``tkeep``, ``tuser``, egress port and order within its flow, and flags
       duplicates, unknown packets and packets at a wrong FI. A packet that
       never arrives is an error unless a recorded fault allows its loss,
       or, for a multicast copy, unless the test has given the scoreboard
       the cells that the PEs counted as refused toward that FI and class
       and the copy's cells still fit in them. It also runs an ideal
       output-queued switch, which gives every packet a baseline latency.
   * - PE cell trace
     - ``ats_fabric_sb_pkg.sv``, ``ats_fabric_env_pkg.sv``
     - Follows every cell through every PE from the link models, for the
       tests that start it (see PE cell trace below).
   * - Port checkers
     - ``dv/checkers/ats_top_*.sv``
     - Bound to both tops in every fabric run (see below).

Every fabric test resets all chips, checks ``ID`` and ``PARAMS``, waits for
``INIT_DONE``, writes ``NODE_ID`` (the FI or plane number) and ``CTRL.ENABLE``
on every chip, and waits until every link reads UP in ``LINK_STATE0``. A cycle
watchdog (``+max_cycles``, 200,000 by default) fails a test that hangs. The
seed is fixed by ``+seed`` and the test is chosen by ``+test``. Progress lines
start with the cycle number.

Packet payloads are a function of a packet id. The first four bytes of every
16-byte chunk hold the id, so both the scoreboard and the link models can name
the packet that any chunk belongs to.

Loss rules
~~~~~~~~~~

With no fault knob in use, every packet accepted by a host port must be
delivered. When a link model drops, corrupts or cuts a cell, the packets whose
chunks the cell holds may be lost, together with the packet before and after
each of them on the same host port, queue and class, because a packet's last
chunk can hold too few bytes to name it. When a link is held down from cycle
``a`` to cycle ``b``, the packets to or from that link's FI that a host
finished sending between ``a`` minus 4,000 cycles and ``b`` plus 2,000 cycles
may be lost. A whole-fabric
reset forgets every packet in flight. The scoreboard prints how many packets
were lost under each rule.

PE cell trace
~~~~~~~~~~~~~

A test can start a trace of every PE's cells at their ports. Each cell that
a link model passes intact into a PE is expected on the output link of its
destination FI (unicast) or of every member of its group (multicast), and
each cell that a PE sends is matched to the cell it copies by source FI,
class and sequence number, and group for multicast. Cells of one input flow
leave an output in order (PE chapter, Cells), so a copy whose later flow
mates leave first is taken as not sent, and a copy still waiting after the
drain was never sent. The trace runs two checks at the end:

* Every copy not sent, apart from those whose input or output link lost
  lock between 3,000 cycles before the cell entered the PE and 4,000 cycles
  after, must be counted by that PE in ``OUT_REFUSED`` or ``OUT_FULL_DROP``
  of its output and class. The copies not sent outside the faults are
  listed with the unicast cells their output held when they entered and
  the cells it had started in the 1,000 cycles before.
* An output must not start two cells more than 9 cycles apart (one phase
  slot and the control slot) while it holds a unicast cell that entered 50
  or more cycles before the missed phase slot and left after the gap (the
  idle rule of the PE chapter, Cells). Gaps near a lock loss of the
  output's own link are not judged.

A cell counts as entered in the cycle its last beat reaches the PE, seven
or eight cycles after beat 0, so the idle check is that much looser than
the rule. A refused multicast copy is known only once a later copy of its
flow leaves the same output, so the figures of what an output held count
unicast cells alone. With ``+timeline`` the test also prints the unicast
cells every output held in each 1,000 cycles, the most it held in each
class and the longest time a unicast cell of each class waited in it. The
trace assumes that no chip is reset while it runs.

Port checkers
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Checker
     - Rules
   * - ``ats_top_axis_chk``
     - A transfer is held with its payload until ``tready``. At the egress:
       no ``tvalid`` while the logic is in reset (``rst_n`` low and the two
       cycles after it rises), ``tkeep`` non-zero and contiguous, full
       ``tkeep`` on every transfer but the last, no gap inside a packet,
       ``tuser`` bits 15:12 zero and steady through a packet, and a length of
       64 to 9,216 bytes. At the ingress: no ``tready`` while in reset.
   * - ``ats_top_apb_chk``
     - Setup then access phase, stable access until ``pready``, ``pstrb``
       all ones on writes, ``pready`` high in every access phase, known
       ``pslverr``, ``prdata`` and ``irq``, and zero ``prdata`` on a read
       completed with ``pslverr``, which the register map gives only at an
       unmapped address (Registers).
   * - ``ats_top_pcs_chk``
     - On every transmit port: ``sop`` on control beats and with ``valid``
       only, no beat in reset, only control beats in the control slot, cells
       starting in data slots of the link's phase, cells taking consecutive
       data slots (a cut by an idle slot is allowed, since a link that leaves
       UP stops), a valid header (type, chunk count, end count and order,
       reserved bits), and the control beat and cell CRCs. The frame is
       counted from the first cycle out of reset.

Running the tests
-----------------

Run every fabric test in both simulators with::

    python3 scripts/run_tests.py --filter '^fabric_' --sim both

Add ``--sim verilator`` or ``--sim sim`` to use one simulator.

Verilator builds the fabric hierarchically. ``dv/fabric/fabric.vlt``, which
``fabric.f`` lists and the runner passes to Verilator alone, names the two
chip shells as hierarchical blocks, and the runner then adds
``--hierarchical`` and ``--output-groups 8``. Each shell is compiled once
into a library that every instance of it calls, so the C++ no longer grows
with the number of chips. The shells have no parameters, because Verilator
5.052 compiles a parameterized hierarchical block into its parent a second
time, and the plane count of a build comes from ``ATS_FABRIC_PLANES``. No
package in the file list may hold a delay or a ``join_none``, which Verilator
refuses in a library, so the environment forks end on an empty branch and
``join_any``, and the tests wait for a clock edge instead of a delay. When
you change the ports of ``ats_fi_top`` or ``ats_pe_top``, change the shells
with them.

Each library also holds a copy of the testbench packages, because Verilator
gives a hierarchical block the whole file list. That adds about a hundred
small files per library, which the output groups join into a few compile
units.

.. list-table:: Verilator builds with two compile jobs and the compiler cache
   off, on a shared machine whose load average is given
   :header-rows: 1

   * - Build
     - C++ written
     - Build time
     - ``fabric_one_packet`` run
   * - Four planes, flat (every chip instance emitted)
     - 231 MB in 251 files
     - 1,580 s at a load of 22 to 24
     - 20.9 s
   * - Four planes, hierarchical
     - 68 MB in 359 files (FI 42 MB, PE 21 MB, top 5 MB)
     - 938 s at a load of 18 to 32
     - 7.6 s
   * - Four planes, hierarchical with output groups
     - 68 MB in 68 compile units
     - 1,317 s at a load of 38 to 45
     - not timed
   * - Eight planes, hierarchical
     - 82 MB (FI 54 MB, PE 21 MB, top 6 MB)
     - 1,548 s at a load of 17 to 38
     - not timed
   * - Eight planes, hierarchical with output groups
     - 82 MB
     - 990 s at a load of 20 to 28, 729 s of processor time
     - not timed

The flat eight-plane build wrote 270 MB of C++ and took about 1,600 s in
an earlier CI run. The flat four-plane build used 1,630 s of processor time.
The wall times above depend mostly on the machine's load, so they bound the
gain rather than measure it.

The long runs that measure the targets are listed in ``dv/fabric/long_tests.list`` in the
same format as ``tests.txt``. The runner reads only ``tests.txt`` files, so
``make long`` runs that list, and you can run one of them by copying its line
into a ``tests.txt`` of a scratch tree and pointing ``--root`` at it.

Self-tests
----------

The self-tests run the testbench models against each other, with no RTL. They
are in ``dv/fabric/tests.txt`` and use the top ``tb_fabric_selftest``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``fabric_selftest_bfm``, ``_seed4``
     - Sixteen host sources through a loopback fabric into sixteen sinks, with
       random sizes, classes, gaps, rates, multicast, port maps and packets
       that break the drop rules. The loopback applies the drop rules to the
       transfers as seen, and its drop count per FI must equal the model's.
       Every copy must arrive with no mismatch. A source at 868 per thousand
       must send on 0.863 to 0.873 of the cycles.
   * - ``fabric_selftest_scoreboard``
     - Plants one fault at a time in the loopback: a flipped bit, a dropped,
       duplicated or reordered packet, a wrong port, a wrong ``tuser`` and a
       wrong FI. The scoreboard must count exactly the expected mismatches of
       the expected kind, and a dropped packet that a recorded cell names must
       count as an allowed loss. With ``+planted_fatal`` the first plant is
       judged as a normal run, and the test must fail.
   * - ``fabric_selftest_apb``
     - APB tasks against a register model: a read in the first cycle after
       reset, a table command refused during initialization, unmapped and
       read-only accesses, table round trips, a command while busy, and
       ``ERR_STATUS`` with ``irq``.
   * - ``fabric_selftest_link``
     - A framed beat source through a link model into a receiver: the CRC
       check value, exact latency at 16 and 3 cycles, dropped and corrupted
       cells and control beats, a tail-and-head cell, a sequence-number
       match, and a lock window with no beat inside it. The transmit checker
       watches the source.
   * - ``fabric_selftest_link_controls``
     - The link model's cell rules and entry delay on the same framed
       source: a cell dropped by sequence number, a cell held 300 cycles
       that arrives whole, good, in its flow's order and in a slot of the
       sender's phase, session entries that all arrive 200 to 266 cycles
       late in beats with a good CRC, session entries with ``ACK`` taken out
       for exactly a 1,000-cycle window, a built cell and a corrupted copy
       put on an idle line that arrive as one good and one bad cell, and
       two lock windows.
   * - ``fabric_selftest_stop``
     - A source that honours the stop vector sends packets alternately to
       two FIs through the loopback while the testbench raises one FI's stop
       bit for 400 cycles. No packet to that FI may start while the source
       sees the bit, packets to the other FI must overtake the held ones,
       and every packet arrives in order.
   * - ``fabric_selftest_model``
     - The reference model against cases worked out by hand in
       ``dv/tests/cases/fabric_model_cases.txt``: delivery, port maps, every
       drop rule, multicast groups, cell counts and ideal switch latencies.

Fabric tests
------------

The fabric tests are in ``dv/fabric/tests.txt`` and use the top ``tb_fabric``,
built from ``dv/fabric/fabric.f`` (four planes) or ``dv/fabric/fabric8.f``
(eight planes). A test that fails on the
design stays listed with the reason as a known issue. The status column gives
the result of the last run, in Verilator and, where the test is listed for it,
in the four-state simulator, on the design with the end-to-end cell CRC, the
stop output and the shared package of this release. Where a test is listed as
a known issue only because of an assertion inside the design or the ``ends``
field, the status also gives what the scoreboard saw when that run was
repeated with assertion failures counted but not stopping the run.

.. list-table::
   :header-rows: 1
   :widths: 20 40 20 20

   * - Test
     - What it checks
     - Cover points
     - Status
   * - ``fabric_one_packet``
     - One 300-byte packet from FI 0 port 0 to FI 1. It must arrive on port
       0 with the right bytes and ``tuser``, and the link counters must show
       the two cells the model predicts at FI 0, at the planes and at FI 1.
       No CRC error, link loss or header drop on any chip.
     - cell sent, cell with a pause
     - Passes in both simulators. Delivered and counted as expected.
   * - ``fabric_random_unicast``, ``_8planes``
     - Eight packets of 64 to 9,216 bytes from every host port to uniform
       random destinations and classes, random gaps and rates, random
       ``tready`` at every egress port. Every packet arrives intact and in
       flow order, and every error counter stays zero.
     - packet length by class, held transfer, back-to-back APB
     - Passes at four and eight planes in both simulators. The eight-plane
       Verilator build takes about 990 s, inside the runner's limit of
       1,800 s, so the run is required.
   * - ``fabric_host_drops``
     - A mix of good packets and packets that break each drop rule (short,
       long, ``tkeep`` zero, a hole in ``tkeep``, a partial middle transfer,
       a destination at or above ``NUM_FI``). ``PKT_DROP`` of each FI equals
       the model's count, ``ERR_STATUS`` bit 0 is set, clears on a write of
       one, and drives ``irq`` when enabled.
     - APB error response
     - Passes in both simulators. All good packets delivered, all bad ones
       dropped.
   * - ``fabric_reset_mid_traffic``
     - Every chip reset at once in mid-traffic, asserted between clock
       edges. In the first cycle out of reset, an APB read of ``ID`` on an FI
       and a PE completes in its access phase without error, ``STATUS`` reads
       0 and a table command is refused. A host presents a packet in the same
       cycle, which is not taken while the FI initializes and must arrive
       once the fabric is enabled. New traffic then arrives in full.
     - reset in a packet, transfer held through initialization
     - Passes in both simulators. The first-cycle accesses behave as
       specified, the held
       packet and all new traffic arrive.
   * - ``fabric_reset_fi_alone``, ``fabric_reset_pe_alone``
     - One chip reset alone in mid-traffic and brought back. Packets to or
       from the reset chip may be lost, no other packet may be.
     - link down and up
     - The PE case passes in both simulators. The FI case passes in the
       four-state simulator (seed 1) since the host model raises no transfer
       while its FI is in reset. Before that, the model raised ``tvalid``
       after a gap that ended inside the reset and withdrew it at the first
       edge after ``rst_n`` rose, which the host port checker flagged.
   * - ``fabric_sync_allocators``
     - All 16 host ports start together and send the same 16-cell packets to
       the same destination, round after round, so every allocator starts
       on the same plane. Everything arrives.
     - cell sent on every plane
     - Passes in both simulators. All packets delivered.
   * - ``fabric_loss_cell_drop``
     - One cell dropped on an FI-to-PE lane, one on a PE-to-FI lane and one
       corrupted. Only the packets those cells hold may be lost, the PE
       counts one CRC error and sets ``ERR_STATUS`` bit 2, and the FI that
       was to receive the dropped cell sets bit 4.
     - cell dropped, cell corrupted
     - Passes in both simulators. Three packets lost as allowed, all others delivered, and
       the counters and error bits as expected.
   * - ``fabric_corrupt_straddle``
     - A corrupted cell that holds one packet's tail and the next packet's
       head. Only the packets in that cell may be lost.
     - tail-and-head cell corrupted
     - Passes in both simulators. Four packets lost as allowed, all others delivered.
   * - ``fabric_plane_down``
     - One plane link held down for 3,000 cycles in mid-traffic, then up.
       The link comes back UP, ``LINK_DOWN`` reads 1 at both ends, FI
       ``ERR_STATUS`` bit 1 is set, and only packets to or from that FI
       around the fault may be lost.
     - lock lost inside a cell
     - Passes in both simulators. Eleven packets lost as allowed, all others delivered.
   * - ``fabric_crc_limit``
     - Eight cells toward FI 1 on plane 2 corrupted in mid-traffic, the
       reset ``CRC_ERR_LIMIT`` of ``LINK_CFG``. The link goes down and comes
       back UP, ``LINK_DOWN`` reads 1, FI 1 ``ERR_STATUS`` has bits 1 and 7
       set, no other FI has bit 7, no FI has bit 11, and only packets to or
       from FI 1 around the fault may be lost.
     - CRC error limit reached
     - Not yet run. It elaborates, and it is listed as a known issue until
       it has run.
   * - ``fabric_plane_drop_mid_packet``
     - Two 9,216-byte packets arrive, a plane is lost while the third is
       sprayed, and five more follow. Only the third may be lost.
     - lock lost inside a cell
     - Passes in both simulators. All eight packets delivered.
   * - ``fabric_plane_drop_early``
     - Eight 9,216-byte packets from one port, with a plane lost while the
       third is sprayed, about 360 cycles after the links came UP. At least
       six must arrive.
     - lock lost inside a cell
     - Passes in both simulators, with the discard and plane-passed loss
       rules.
   * - ``fabric_seq_wrap``
     - More than 4,096 cells on one source, destination and class, with the
       cell numbered 4,095 dropped, so that the window holds a gap while the
       numbers wrap. Only the packets in that cell may be lost.
     - sequence wrap
     - Passes in both simulators. One packet lost as allowed, all others delivered.
   * - ``fabric_weight_change``
     - Four sources into one FI under load while the source weights are
       rewritten twice. Everything arrives intact and in order.
     - table write under load
     - Passes in both simulators. All packets delivered.
   * - ``fabric_mcast``, ``fabric_mcast_failed_plane``
     - Multicast to groups written in every PE, and to a group with a member
       whose link on one plane failed before the traffic. Every member
       receives every packet.
     - multicast copy
     - Known issue. Multicast is not built.
   * - ``fabric_stop_honoured``
     - Host port 0 of FI 0 alternates 256 to 1,024-byte packets in class
       1 to FI 1 and FI 2 at 500 transfers per thousand cycles. Every port
       of FIs 2 and 3 floods FI 1, whose host ports take one transfer in
       ten, so FI 0's queue to FI 1 reaches its limit. The host honours the
       stop vector 32 cycles after it changes. Over a 60,000-cycle window
       the flow to FI 2 must deliver 99% of the bytes offered in it, the
       stop bit of FI 1 class 1 must have been raised and that of FI 2
       never, and the host may meet ``tready`` low for at most 16 cycles in
       a row. After the drain every packet has arrived in order and every
       stop bit is low.
     - stop raised, packet held back, packet overtaking a held one
     - Passes. At seed 1 the flow to FI 2 kept 0.9984 of its offered rate,
       the host met ``tready`` low on 25 cycles (at most one in a row), and
       the stop was raised on 44,114 of the 60,000 cycles. The window was
       20,000 cycles before, where the packets in flight at its edges moved
       the ratio by about 1%: on the same design seed 1 gave 0.9891, a
       failure, and seed 3 gave 1.0006.
   * - ``fabric_shared_room``
     - FI 1 port 0 sends 64 to 9,216-byte packets in class 0 to FI 0 at 300
       transfers per thousand cycles, which leave on FI 0's otherwise idle
       port 0. The run is made twice from reset. In the second, port 1 of
       FIs 1 to 3 also sends 1,000 to 9,216-byte packets in class 1 to FI 0
       at full rate, three times what FI 0's port 1 drains. Every host
       honours the stop vector after 32 cycles. Over a 20,000-cycle window
       after 5,000 of warm-up the class-0 flow must pass 99% of the bytes it
       offered in the window, and the 99th-percentile latency from offer of
       its packets may grow at most 1.2 times. The run prints the credit,
       egress and PE state listed under Targets.
     - isolation of a class from another class's egress room
     - Known issue (see the known issues).
   * - ``fabric_stop_ignored``
     - The same traffic with a host that ignores the stop vector. The host
       must meet ``tready`` low for more than 16 cycles in a row, the last
       resort, and every packet must still arrive in flow order.
     - ``tready`` low on a full queue
     - Passes. The host met ``tready`` low for up to 716 cycles in a row and
       all 780 packets arrived in order. The printed rate of the flow to
       FI 2 is not judged here, because a host held by ``tready`` takes
       fewer packets from its schedule and the offered bytes are counted
       from the packets it took.
   * - ``fabric_voq_port_share``
     - Host port 0 of FI 0 sends forty 9,216-byte packets to FI 1, whose
       host ports are stalled, with ``VOQ_ALPHA`` 0 and the other ports
       idle. Once the port is held for good, the cells it handed over less
       the cells sent on the planes, the open cell and two transfers in the
       input slice must exceed a quarter of ``VOQ_CELLS``. Everything
       arrives once FI 1 drains.
     - queue at its threshold
     - Known issue. The buffer is split by host port: the port stopped with
       221 cells held. All 40 packets arrived after the drain.
   * - ``fabric_mcast_groups``
     - Eight packets per port, 60% multicast, to groups of one FI, two FIs
       (one of them the sender for FI 0 and FI 2), every FI, FI 3 alone and
       FIs 0 and 1, mixed with unicast in every class. Every copy arrives at
       every member in order per source port, class and group, and at least
       one copy reaches its own sender.
     - multicast copy, copy to the sender
     - Known issue. Multicast is not built.
   * - ``fabric_mcast_fi_off``
     - FI 3 is held in reset with its links silent for the whole run. The
       other FIs multicast to groups without it and send unicast among
       themselves. Every copy arrives.
     - multicast with an FI that no plane reaches
     - Known issue. Multicast is not built.
   * - ``fabric_mcast_egress_stall``
     - FI 0's host ports are stalled while FIs 1 to 3 send twelve 9,216-byte
       unicast packets each to it. FI 1 (``SEG_LEN`` 1) and FI 2
       (``SEG_LEN`` 40) send multicast to eight groups that include FI 0,
       in 39-cell and 54-cell segments. After 4,000 more cycles FI 0's ports
       are released. No cell may be lost, and segments of both lengths must
       have been seen on the links.
     - 39-cell and 54-cell segments at a full egress
     - Known issue. Multicast is not built.
   * - ``fabric_mcast_slow_member``
     - Review case L3-6. Five host ports send six 9,216-byte multicast
       packets each in class 2 to groups that all include FI 3, whose host
       ports take one transfer in five. FI 3 has its four multicast pause
       thresholds at 1. Unicast probes in class 2 from FI 2 to FI 0 and
       from FI 0 to FI 1 must keep 99% of their offered bytes over 20,000
       cycles. Every copy to FIs 0 to 2 must arrive. Copies may be missing
       at FI 3 alone, and the scoreboard allows them only while their cells
       fit in the sum of every PE's ``OUT_REFUSED`` of output 3 and class 2.
       The cells of the missing copies must equal that sum.
     - pause at a segment boundary, copy refused at the threshold
     - Passes in Verilator at seed 1. Three of 954 copies, all at FI 3,
       were missing, 117 cells, and PEs 0 and 1 counted 39 and 78 cells
       refused toward FI 3 in class 2.
   * - ``fabric_mcast_plane_fail``
     - Random unicast and multicast to three groups. Once a plane link is
       seen inside a multicast segment, that whole plane is held down for
       3,000 cycles. Only packets within the window of the loss rules may be
       lost, and multicast sent after the plane returns must arrive.
     - plane lost inside a multicast segment
     - Passes in Verilator at seed 1. Plane 3 was down from cycle 24,130 to
       27,130, and 1,764 of 1,824 copies arrived, the other 60 lost within
       the windows. It failed while the PE input put its close marker into
       an elastic slot (see the ingress chapter of the PE design notes).
   * - ``fabric_mcast_cut``
     - FI 1 sends 1,200 to 2,000-byte multicast packets in class 2 to
       FIs 0, 2 and 3, whose ``MCAST_TIMEOUT`` is 32,000 and whose total
       multicast pause thresholds are 1. Once one of FI 1's links is seen
       inside a segment, that link alone goes down for good, so its PE
       replicates the part of the segment it has and the members hold it
       open and pause multicast. Four probes sent 3,000 cycles later from
       another port of FI 1 must reach every member within a quarter of
       ``MCAST_TIMEOUT`` of the failure, and no member may report a
       multicast timeout (error bit 9).
     - multicast cut named to the members
     - Known issue. At seed 1 the failure cut both cells of the segment
       inside the link model, so no member held a partial segment, and the
       probes took more than 8,000 cycles with the pause thresholds at 1.
       The naming itself is tested by ``fi_reseq_mcast_cut`` and
       ``fi_entry``.
   * - ``fabric_fi_power_off``
     - FI 3 sends sixty 9,216-byte packets in class 0 to FI 0, with
       ``SOURCE_CAP`` 352 at FI 0, while its link models drop every cell it
       sends. Its credits then stay outstanding with no cell behind them, so
       it holds FI 0's whole pool. FIs 1 and 2 offer class 0 to FI 0 at 300
       transfers per thousand cycles and must get less than half of it. FI 3
       is then powered off (reset held, links silent). After 48 cycles of
       silence, the reclaim time of ``QUIET_TIME`` (8,192), one ``REFRESH``
       (4,096) and 2,000 cycles for grants to travel, FIs 1 and 2 must each
       deliver 99% of what they offer over 20,000 cycles.
     - credit reclaimed from an unreachable source
     - Passes in the four-state simulator, run by hand at seed 1: FI 1 got
       none of its offered bytes while FI 3 held the pool, and after the
       reclaim FIs 1 and 2 delivered 514,395 and 520,232 bytes in cycles
       33,998 to 53,998 against 365,844 and 365,686 offered (the offered
       count takes only packets the host has taken, so the ratio is above
       one). Not run in Verilator since the session was built, so it stays a
       known issue there.
   * - ``fabric_fi_double_reset``
     - FI 2 is reset in mid-traffic and again 300 cycles after the first
       reset ends. Only packets to or from FI 2 from the first reset to the
       quiet time after its links are UP again may be lost, and traffic to
       and from FI 2 must resume.
     - reset during the link hold-down
     - Known issue. In a four-state run at seed 1 with the session built,
       FI 2's links were UP again 16,763 cycles after its first reset, and
       FI 1's credit scheduler checker then saw a credit end for source 2
       class 7 that the flush had already released, because the egress does
       not yet forget a flushed source.
   * - ``fabric_pe_reset_in_restart``
     - FI 1 is reset in mid-traffic, and PE 2 is reset 4,000 cycles later,
       while FI 1 is still restarting. Losses are allowed for FI 1 as above
       and for every FI while PE 2 is down. Traffic to and from FI 1 must
       resume.
     - PE reset during a new session
     - Known issue. In a four-state run at seed 1 with the session built,
       13 packets of FI 1 were joined across its restart at the other FIs by
       cycle 36,533 (the run was stopped there), because the egress does not
       yet forget a flushed source. The link handshake fault seen in PE 3 in
       an earlier run did not occur.
   * - ``fabric_plane_flap``
     - Under random unicast, FI 1's link on plane 2 is taken down for 1,500
       cycles three times, then the whole plane three times, with 2,500
       cycles UP between. ``LINK_DOWN`` must read 6 at FI 1 and at PE 2
       link 1, and 3 at the other ends.
     - link down and up repeatedly
     - Passes. The link checker now checks the entry handshake only while
       the link is UP, as the link chapter allows a producer to withdraw an
       entry when the link leaves UP.
   * - ``fabric_statistics``
     - Random unicast and multicast with one packet in ten breaking a drop
       rule, a dropped and two corrupted cells and three corrupted control
       beats. At the end every FI's ``PKT_DROP`` equals the model's count,
       and at both ends of every link ``LINK_CELLS_TX``, ``LINK_CELLS_RX``,
       ``LINK_CRC_ERR`` and ``LINK_DOWN`` equal what the link models saw.
       ``HDR_DROP`` is zero on every PE.
     - counter read after faults
     - Passes in Verilator (seed 1). Before the FI kept the multicast
       allowance given while its link trained, FIs 2 and 3 counted a window
       of 32 cells as used on every plane and never sent multicast again.
   * - ``fabric_statistics_unicast``
     - The same with unicast only (``+mcast_permille=0``). Every PE's 64-bit
       counters are also compared: per input link the good cells received
       (link field 1) and the cells and control beats dropped for CRC or
       framing (field 4), per link the cells sent (field 0), and
       ``OUT_CELLS`` per output and class against the cells of that class
       that the link model saw leave the output.
     - counter read after faults
     - Known issue. The link fields match. ``OUT_CELLS`` reads 0 for every
       output and class, 123 of the 128 compared counters.
   * - ``fabric_registers_unmapped``
     - Reads of unmapped addresses at every FI and PE (Registers: zero with
       ``pslverr``): gaps between registers, the address past the last link,
       link field, short link counter, class, host port and queue of each
       counter array, the other chip's registers and arrays, and the top
       word. Each is followed by a read of ``ID``. The reads are made once
       the fabric is up, 1,500 cycles into random unicast and multicast
       traffic, and after it has drained with every copy delivered.
     - unmapped read, refused read next to counters holding counts
     - Passes in both simulators (seed 1).
   * - ``fabric_loop_latency``
     - Every host port offers 30 transfers per thousand cycles of class-0
       packets of 64 to 1,500 bytes to random destinations for 20,000
       cycles, and the fabric drains. The legs of the credit loop are timed
       at the FIs' ports from the first packet to the end of the drain (see
       `Credit loop legs`_). Every packet must arrive, every leg must have
       been timed, every request must have been answered by a grant of its
       total, no source may send a cell beyond the grants it received, and
       the round trip and the credit loop must each stay within the 382
       cycles of credit lifetime that the pool covers at the destination's
       full drain rate (credit protocol chapter, Grants).
     - credit loop at light load
     - Passes in Verilator (seed 1). The shortest legs were 43 cycles for
       a request, 43 for a grant, 29 from a grant to its first cell, 56 for
       a cell, 50 from the last cell to its packet, 111 for the round trip
       and 129 for the credit loop, whose longest was 175.
   * - ``fabric_strict_hold``
     - Review case DR-4. Ports 1 to 3 of FI 1 send 9,216-byte packets in
       classes 6 and 7 to FIs 2 and 3 at full rate, and 1,500 cycles later
       port 0 sends four class-0 packets to the idle FI 0, which grants them
       at once. FI 1 serves the strict classes first, so it holds the
       granted class-0 cells past ``LOSS_TIMEOUT`` and ``GRANT_LIFETIME``.
       Every packet must arrive, the class-0 packets must have waited more
       than 4,096 cycles after the host sent them, the STATUS entries of FI 1
       to FI 0 in class 0 must show credit returned, and no FI may flag a
       cell declared lost at FI 0 or a credit count below zero.
     - grant returned unused, strict class starving a granted class
     - Passes in both simulators. In Verilator the class-0 packets waited
       up to 13,516 cycles and FI 1 reported 585 credits returned.
   * - ``fabric_dest_down``
     - Review case DR-4. Under random unicast every plane link of FI 2 is
       held down for 8,192 cycles, twice ``LOSS_TIMEOUT``, with
       ``QUIET_TIME`` raised to 24,576 so that no session ends. Packets to
       and from FI 2 near the outage may be lost under the link rule, no
       packet may arrive twice, packets sent afterwards must flow between
       FI 2 and every other FI, and no credit count may go below zero.
     - every link of one FI down
     - Passes in both simulators. In Verilator, 40 copies were lost under
       the rule and 616 sent after the outage arrived.
   * - ``fabric_cex_block_timer``, ``_late``
     - Credit model counterexample. Three one-cell packets of one flow from
       FI 0 to FI 1 (``SEG_LEN`` 1), cells ``n`` to ``n`` + 2, the second
       1,000 cycles after the first (200 in the late form) and the third
       right behind it. The link models into FI 1 drop ``n`` and hold
       ``n`` + 1 for ``LOSS_TIMEOUT`` - 100 cycles (6,144 in the late
       form). FI 1 must count exactly one loss in the class, and the
       second and third packets must arrive. The late form also requires
       that ``n`` + 1 arrives after ``n`` was declared lost, so that the flow
       waits for ``n`` + 1 afresh.
     - blocked timer restart
     - Pass in both simulators. In both, ``n`` was declared lost about
       4,170 cycles after ``n`` + 1 reached the link models into FI 1. In the first form ``n`` + 1
       arrived about 140 cycles before that, so the wait on it was not
       reached; in the late form it arrived 2,006 cycles after the loss and
       was delivered.
   * - ``fabric_cex_reorder_window``
     - Credit model counterexample. Host port 0 of FI 0 sends class 0 to
       FI 1 at full rate. The link model of plane 2 into FI 1 holds one
       cell for 2,000 cycles, with the flow's later cells on that plane
       behind it. Every packet must arrive in order with no loss declared,
       the other planes must have carried cells more than ``SOURCE_CAP``
       ahead of the held one, and none ``TOTAL_LIMIT`` or more ahead.
     - reorder window of the total limit
     - Passes in both simulators. The other planes carried cells up to 482
       ahead of the held one, and all 107 packets arrived. An earlier form
       with all four host ports passed its scoreboard checks but failed its
       own wait for the held queue, because four ports keep the plane link
       full and the link model's queue never drained.
   * - ``fabric_cex_double_restart``
     - Credit model counterexample. ``QUIET_TIME`` 2,400 on every FI, just
       above twice a transit bound of 1,150 cycles, and the link models
       hold FI 0's session entries to FI 1 for 1,000 cycles. FI 1 is
       reset, and reset again 100 cycles after it first sends FI 0 an
       entry of an UP session. Both sessions must come UP and stop sending
       session entries after the settle time, traffic between the two must
       resume, every GRANT total any FI sends must be a request total or
       segment end its source sent in its current or previous session, no
       credit count may go below zero, and cells in flight toward FI 0 and
       FI 1 must stay within ``CREDIT_POOL``.
     - double restart, late session entries
     - Passes in both simulators. FI 1's session with FI 0 came UP 5,689
       cycles after its links, 589 GRANT totals were checked, and at most
       82 and 139 cells were in flight toward FI 0 and FI 1.
   * - ``fabric_cex_whole_segment``
     - Credit model counterexample. FI 0 has ``CREDIT_POOL``,
       ``TOTAL_LIMIT`` and ``SOURCE_CAP`` 64, every FI ``REQUEST_WINDOW``
       64 and ``SEG_LEN`` 1, and each FI sends three 9,216-byte packets
       (39-cell segments) in class 2 to FI 0, whose host ports hold
       ``tready`` low for 5,000 cycles. The cells that reach FI 0 in that
       time must be whole segments within 64, every GRANT total must be a
       request total or segment end, and every packet must arrive once
       ``tready`` rises.
     - whole-segment grants at a full limit
     - Passes in both simulators. Exactly 39 cells reached FI 0 during the
       stall, and all 12 packets arrived afterwards.
   * - ``fabric_cex_reset_hold_down``
     - Credit model counterexample. FI 2 sends class 0 to FI 0 at full rate
       and FI 0 is reset in mid-traffic. FI 0 must send no HELLO out of
       DOWN for twice the reset ``QUIET_TIME`` after reset, FI 2's first
       session entry to FI 0 must come less than ``QUIET_TIME`` after FI 0's
       links leave DOWN (so it flushed before), cells in flight toward FI 0
       must stay within ``CREDIT_POOL`` once its links are back, and
       traffic to and from FI 0 must resume.
     - reset hold-down
     - Passes in both simulators. FI 0 first left DOWN 16,403 cycles after
       reset, FI 2 flushed by cycle 33,893 against 41,005, and at most 205
       cells were in flight toward FI 0.
   * - ``fabric_cex_reclaim_restart``
     - Credit model counterexample. FI 3 sends class 0 to FI 0 at full
       rate. Its links go down for ``QUIET_TIME`` / 2, come back UP at both
       ends, and go down for good 100 cycles later, with FI 3 sending in
       those 100 cycles. FI 0 has ``LOSS_TIMEOUT`` 0, so a packet of FI 3
       cut by the first outage stays open until the flush, and FI 3 a
       ``GRANT_LIFETIME`` above the outage. FI 0's first class-0 packet
       discard after the second outage must come ``QUIET_TIME`` to
       ``QUIET_TIME`` + ``QUIET_TIME`` / 16 + 1,024 cycles after it began,
       and cells in flight toward FI 0 must stay within ``CREDIT_POOL``.
     - reclaim timer restart
     - Passes in both simulators. The probes got nothing from
       ``QUIET_TIME`` / 2 + 1,000 to ``QUIET_TIME`` - 200 cycles after the
       second outage and 1.32 of their rate in the window after the reclaim
       time, and at most 243 cells were in flight toward FI 0.
   * - ``fabric_control_loss``
     - Review case DR-1. One control beat in eight is corrupted on every
       link in both directions for 20,000 cycles under full random unicast,
       with ``CRC_ERR_LIMIT`` raised to 255 so that no link goes down. Every
       packet must arrive, no link may leave UP, and every link's CRC error
       count must equal the beats the models corrupted. The four-state run
       takes about 15 minutes.
     - control beat loss under load
     - Passes in both simulators. In Verilator all 3,447 copies arrived.

Third review cases
------------------

These tests cover the cases of the review of the changed plan (``L3`` in the
review table). They are in ``dv/fabric/tests.txt``, run in Verilator, and
check every packet through the scoreboard as the other fabric tests do.

.. list-table::
   :header-rows: 1
   :widths: 20 40 20 20

   * - Test
     - What it checks
     - Cover points
     - Status
   * - ``fabric_mcast_cap_plane_fail``
     - Review case L3-7. Ports 0 to 2 of every FI send unicast at full rate
       in classes 0, 1 and 3 to 5 to FIs 0 and 1, and port 3 sends
       9,216-byte multicast in class 2 at full rate to four groups of every
       FI, which is meant to keep every PE at its multicast cap. Each FI's class 2
       threshold is 256 cells. After 5,000 cycles plane 1 is held down for
       15,000 cycles. At the end of the outage and again after the drain,
       every PE must read zero in ``OUT_FULL_DROP`` of every output and
       class and in link field 10 of every link, and must not have error
       bit 4 set. Losses are allowed only for packets around the two edges
       of the outage, and for multicast copies that the PEs refused at a
       member's threshold: the class 2 cells of ``OUT_REFUSED`` toward each
       FI, summed over the PEs, are given to the scoreboard, which spends
       them only on copies that no window covers. The multicast cells each
       PE took in less a quarter of the copies it sent are printed, which
       is the multicast it holds while no copy is refused. The allowance
       outstanding, which also counts against the cap, is not seen at the
       ports. The line in ``tests.txt`` also runs the PE cell trace
       (``+trace=1``).
     - unicast at the pool with a plane failed and multicast at its cap
     - Passes in Verilator at seed 1, and at seeds 2 to 5 run from a test
       list of their own. At seed 1 the PEs refused 1,092 multicast cells
       toward FI 0 and 1,209 toward FI 1, and 76 copies were lost as
       allowed. A copy of the test that read ``OUT_REFUSED`` of every class
       found no unicast cell refused at seeds 1 and 4. The unicast delivery
       depends on these refusals (known issues, weaknesses). With the PE
       cell trace it passes at seeds 1 to 4, and every copy a PE did not
       send outside the fault was counted in ``OUT_REFUSED`` of class 2.
   * - ``fabric_plane_fail_classes``
     - The traffic of ``fabric_mcast_cap_plane_fail`` with unicast in every
       class but the multicast class 2, class 7 included, and the PE cell
       trace. After 4,000 cycles both directions of every link of plane 1
       lose lock for 3,000 cycles, and once PE 1 reads every link UP the
       traffic runs 5,000 cycles more. This happens twice, then the
       traffic stops and the fabric drains. The checks are those of
       ``fabric_mcast_cap_plane_fail`` (``OUT_FULL_DROP``, link field 10
       and error bit 4 at zero, losses only around the edges of each
       outage or within the refused class 2 cells), the two checks of the
       trace, and unicast of every class and multicast done more than
       2,000 cycles after the last recovery must have arrived. ``+downs``,
       ``+down``, ``+after`` and ``+warmup`` change the outages.
     - unicast of seven classes and multicast at the cap through repeated
       plane failures
     - Passes in Verilator at seed 1 (the line in ``tests.txt``) and seed
       2, in 68 to 80 s each, and at seeds 1 to 4 on the RTL before the
       present overlapped read requests. At seed 1 on that RTL, 1,107 of
       1,163 copies arrived and 56 were lost as allowed, no copy stayed
       outstanding, and every copy the PEs did not send outside the
       outages was counted in ``OUT_REFUSED`` of class 2. It does not find
       the unicast loss of the first form of the overlapped read requests
       (known issues, weaknesses).
   * - ``fabric_mcast_stall_control_loss``
     - Review case L3-10. ``fabric_mcast_egress_stall`` with one control
       beat in three corrupted on every link in both directions, from the
       start of traffic until 2,000 cycles after FI 0's ports are released,
       and ``CRC_ERR_LIMIT`` at 255. Every copy must arrive, and no FI may
       count a multicast cell dropped for lack of room (class field 5) or
       set error bit 10.
     - pause entry lost in a stall
     - Passes in Verilator at seed 1, with 1,945 control beats corrupted.
       Whether the present egress reserve or the pause state in every
       beat carries it is not told apart by this run.
   * - ``fabric_mcast_session_fi_reset``, ``_pe_reset``, ``_link_down``
     - Review cases L3-3 and L3-4. FI 1 sends 9,216-byte multicast from
       ports 0 and 1 to three groups with ``SEG_LEN`` 40, beside random
       unicast on every other port. Once one of FI 1's links is seen three
       cells into a segment, FI 1 is reset, the PE of that plane is reset,
       or that link is held down for 3,000 cycles. Losses are allowed only
       for packets from or to the chips involved, done up to 12,000 cycles
       after the links are UP again, so every packet sent after that must
       arrive, and multicast sent after it must be delivered. Then every
       PE's ``MCAST_CAP`` is set to 127 and its error status cleared, and
       every FI sends four 9,216-byte multicast packets, which make 77-cell
       segments. Every copy must arrive, and no PE may count a segment
       dropped without allowance (link field 11) or set error bit 8, which
       a leak of 51 cells of allowance or held cells would cause.
     - FI reset, PE reset and link loss inside a multicast segment
     - Known issues. The link loss no longer makes the PE input checker
       fire, and every copy of the 77-cell segments arrives, but ten
       unicast packets of other FIs are lost to PE 2's unicast thresholds.
       The two resets ran into the cycle watchdog before their final check
       (see the known issues list).

Session start-up and quiet drops
--------------------------------

These tests cover a session that must come UP when its peer has no traffic
for it, and the error bit of a quiet drop. They are in
``dv/fabric/tests.txt``, run in both simulators, and check every packet
through the scoreboard. In the two session tests every chip leaves reset
together except FI 1, which leaves it a stagger later, and every FI is given
``QUIET_TIME`` and ``REFRESH`` over APB at its configuration. A pair of FIs
is taken when one side's first session entry carries ``ACK`` and the
other's does not: the first side answered a SYNC of a peer that came UP on
that answer. The answering FI is given four packets of 64 to 2,000 bytes for
that peer at once, and the peer has none for it. Each packet must arrive
within twice ``REFRESH`` plus six transits of 500 cycles after the answer,
and ``REFRESH`` more for every entry that the link models took out. The peer
is UP one transit after the answer, and the answering FI must come UP within
``REFRESH`` and two transits of that (Sessions in the credit protocol
chapter). A request that changed while the session was in SYNC was dropped,
and the refresh sends it again within ``REFRESH``. The request, the grant
and the cells take one transit each. The message model of the credit
protocol checks the answer rule with entries lost and overtaken (run
``answer`` of ``make model``, Model checks in the credit protocol chapter),
but not this bound.

.. list-table::
   :header-rows: 1
   :widths: 20 40 20 20

   * - Test
     - What it checks
     - Cover points
     - Status
   * - ``fabric_session_lost_answer``
     - Reset values of ``QUIET_TIME`` and ``REFRESH``, and a stagger of
       1,000 cycles, so FI 1 refreshes its answer inside the peer's settle
       time. From each answer on, the link models take out every session
       entry with ``ACK`` that the peer sends for its longest settle time
       and a transit, which covers every answer it can send in its settle
       time.
     - answers of an UP peer lost
     - Passes in both simulators at seed 1. FI 1 answered the SYNC of FIs
       0, 2 and 3, and the link models took out three entries with ``ACK``
       of each peer: its answer on coming UP and its answers to FI 1's next
       two entries. The fourth answer brought FI 1 UP, and the last packet
       arrived at cycle 33,711 against a bound of 44,048. On the RTL before
       the session answers each peer answered once, in its settle time,
       that answer was lost, and no packet had arrived by the bound of
       35,856.
   * - ``fabric_session_late_refresh``
     - ``QUIET_TIME`` 5,000, so the settle time ends 2,500 to 2,836 cycles
       after the peer comes UP, and a stagger of 3,400 cycles, so FI 1's
       next session entry comes about 3,400 cycles after its answer.
       Nothing is lost.
     - refresh after the settle time
     - Passes in both simulators at seed 1. Each peer answered FI 1's
       entry with ``ACK`` at once, and the last packet arrived at cycle
       24,995 against a bound of 31,760. On the RTL before the session
       answers the peers ignored FI 1's entries 3,340 and 7,436 cycles after
       its answer, and no packet had arrived by the bound.
   * - ``fabric_quiet_drop_crc``
     - FI 3 is powered off, so FI 0 has no session with it. The link model
       into FI 0 on plane 0 carries six unicast cells that name FI 3 as
       source, 40 cycles apart, each with one payload bit flipped after
       its cell CRC was computed. FI 0's link field 4 of plane 0 must count
       six, ``ERR_STATUS`` bit 2 must be set and bit 5 clear, and no link
       may leave UP. One intact cell from FI 3 must then set bit 5 and leave
       link field 4 unchanged, and packets of FIs 1 and 2 to FI 0 must
       arrive afterwards.
     - bad cell of a source without a session
     - Passes in both simulators at seed 1, with ``ERR_STATUS`` 0x004
       after the six bad cells and 0x024 after the intact one. On the RTL
       that counted a quiet drop at the first beat of a cell, the bad cells
       set bit 5.

Targets
-------

The targets are measured by the long runs in ``dv/fabric/long_tests.list``
(``make long``), as the interface specification states them (Performance
targets). Each test fails when its target is missed. In every one the
sources offer on a fixed schedule (see the host models), so traffic that the
fabric holds back in a host counts as offered and not delivered, and the
delivered bytes are counted per transfer at the egress ports by the source
port in ``tuser``.

.. list-table::
   :header-rows: 1

   * - Target
     - Test
     - Measurement
   * - Throughput: at least 97% of offered traffic delivered
     - ``fabric_throughput``
     - Eight planes. Every host port offers 868 transfers per thousand
       cycles (200 Gb/s) of packets of 64 to 9,216 bytes to uniform random
       destinations in class 0, with ``tready`` always high. After 20,000
       cycles of warm-up, the bytes that the egress ports pass in a window
       of 100,000 cycles are divided by the bytes that the schedules offered
       in the same window. ``+min_length`` and ``+max_length`` set other
       packet sizes. A host leaves one idle cycle after every packet unless
       ``+back_to_back=1`` is given, which the 64-byte run needs because its
       packets are one transfer long. ``+floor`` gives the figure that the
       known issues list for a missed target, and the run also fails below
       it. Only ``fabric_throughput`` is given one, on its list line, because
       the 64-byte and 1,500-byte runs have no figure on the present design.
   * - Fairness: each source within 2% of its weight
     - ``fabric_fairness``, ``fabric_fairness_full_rate``,
       ``fabric_fairness_near_share``
     - FIs 0 to 3 send 9,216-byte packets from port 0 to FI 0 port 0 at 868
       per thousand, with source weights 1, 1, 2 and 4 in FI 0. After 5,000
       cycles, the egress port's bytes are summed by source, at transfer
       granularity, over the next 20,000 cells' worth (240 payload bytes a
       cell). Each source's share must be within 2% of its weight's share,
       taken relative to that share. The shares of every 4,000 cells' worth
       in the window are printed as well and are not checked.
       ``+warmup``, ``+cells`` and ``+block_cells`` change the warm-up, the
       window and the printed block. ``+fi0_permille`` sets the rate of FI
       0's source and ``+other_permille`` that of the other three (868
       unless given), and ``+fi0_schedule=1`` and ``+other_schedule=1``
       make them offer on a fixed schedule. In
       ``fabric_fairness_full_rate`` every source offers its full rate on a
       fixed schedule. In ``fabric_fairness_near_share`` FI 0's source does
       so and the other three offer 600 per thousand, which is still more
       than the weight-4 source's share of the port. The credit limits
       below (``+fi_total_limit`` and the others) are written only when
       given, so that the traffic of the other runs starts at the same
       cycle.
   * - Isolation: other flows keep 99% of their throughput and their 99th
       percentile latency within 1.2 times
     - ``fabric_isolation_mixed``
     - Eight planes. The run is made twice from reset with the same seed.
       Every host port offers 600 transfers per thousand cycles of packets
       of 64 to 2,048 bytes in random classes 0 to 5, one in four of them to
       the hot FI 0 and the rest evenly to FIs 1 to 3, each port from a
       generator of its own. FI 0's ports take a transfer on 150 cycles in a
       thousand, so FI 0 is offered four times what it drains. In the first
       run the packets to FI 0 are drawn and left out, with their schedule
       time kept idle (the ``idle_beats`` of the next packet), so every
       other packet is offered at the same cycle in both runs. Every host
       honours the stop vector with a reaction time of 32 cycles. For each
       flow of one source port to one of FIs 1 to 3, the bytes it passed at
       that FI's egress ports in the window (30,000 cycles after 10,000 of
       warm-up) must be at least 99% of the bytes it offered in the window,
       and the 99th percentile latency from offer of all those packets may
       grow at most 1.2 times. ``+rate``, ``+hot_permille``,
       ``+min_length`` and ``+max_length`` change the load.
   * - Isolation, second case
     - ``fabric_isolation``
     - The run is made twice from reset with the same seed. Ports 0, 2 and 3
       of every FI send random unicast in classes 0 and 2 to 5 at 500 per
       thousand. In the second run, port 1 of every FI also sends class 1 to
       FI 0 port 1 at full rate, four times what that port can drain. Every
       host honours the stop vector with a reaction time of 32 cycles
       (``+honour_stop=0`` makes them ignore it). For every source
       port but the hotspot's, the bytes its packets passed at the egress
       ports in the window (30,000 cycles after 5,000 of warm-up) must be at
       least 99% of the bytes it offered in the window. The 99th percentile
       latency, from a packet's scheduled offer to its last transfer at the
       egress, of the packets offered in the window may grow at most 1.2
       times. The latency from the host's last transfer and the ideal
       output-queued switch latency are printed beside it.

The isolation run also prints, for the packets of the other flows, the
latency and the bytes delivered by the window end to each destination FI,
the cycles their hosts met ``tready`` low, and the cells of each class of FI
0 requested and not granted. The throughput run prints, for each FI, the
share of cell slots its plane links used in each direction, the share of
chunks those cells filled, the host transfers and ``tready`` waits, and the
credit state read from the entries on the links (cells requested and not
granted, granted and not sent, and credits outstanding). Both also print,
sampled over the window, each destination's largest credits outstanding
against its pool and how often its room was below a 54-cell segment, the
cells it granted to each source, the unicast cells its egress held (cells
that arrived on its down links less the class field 0 counters, read every
1,000 cycles) and those plus the credits outstanding, the cells each PE
held for each output, the share of cell slots of each FI's down links, and
the share of its up links' cell slots that an FI used while it held 54 or
more granted cells not yet sent. The fairness run prints the cells FI 0
granted each source and the credits each held against ``SOURCE_CAP``. With
``+trace_period`` it also prints, at that period from the start of traffic
and for ``+trace_cycles`` cycles (20,000 unless given), each source's host
beats, the cycles its host met ``tready`` low, the request and grant totals
and the cells sent and arrived that the links carried, and the bytes FI 0's
port 0 passed.
``+sending_fi=1`` lets only FI 0 offer the throughput load
(``fabric_throughput_one_source``). These runs take
``+fi_credit_pool``, ``+fi_total_limit``, ``+fi_class_limit`` and
``+fi_source_cap`` to write those registers in every FI after bring-up.

The throughput and fairness runs also report the control-slot use of every
link in each direction over their window. A link's control slot is the cycle
of the 33-cycle frame that carries a control beat in every frame. The report
gives the addressed entries per control-slot beat (at most three), the share
of slot beats with all three addressed positions used, the extra control
beats per link and frame with their addressed entries, and the entries the
PEs dropped (``ENTRY_DROP``).

Credit loop legs
~~~~~~~~~~~~~~~~

The throughput run and ``fabric_loop_latency`` time the legs of the credit
loop at the FIs' plane links and host ports, and print the samples, minimum,
mean, 99th percentile and maximum of each leg in cycles. The throughput run
keeps the legs that end inside its window. A cycle is the one in which the
receiving chip or host samples the beat. Entries and cells are decoded from
the link format, and only entries with no flag set are timed. A REQUEST or
GRANT is timed by the first time its total is seen, so a refresh of the same
total is not timed again.

.. list-table::
   :header-rows: 1

   * - Leg
     - From
     - To
   * - Request
     - A new ``req_total`` on an up link of the source FI
     - The same total on a down link of the destination FI
   * - Grant
     - A new ``grant_total`` on an up link of the destination FI
     - The same total on a down link of the source FI
   * - Grant to cell
     - The grant's arrival at the source FI
     - Beat 0 of the first cell that the grant covers on an up link
   * - Cell
     - Beat 0 of a unicast cell on an up link of the source FI
     - Its beat 0 on a down link of the destination FI
   * - Egress
     - Beat 0 of the last cell that holds a chunk of a packet, on a down
       link of the destination FI
     - The packet's first transfer at its host port
   * - Round trip
     - A new ``req_total`` on an up link of the source FI
     - The first grant at the source FI whose total reaches it
   * - Credit loop
     - A new ``grant_total`` on an up link of the destination FI
     - Beat 0 of the first cell that the grant covers, on a down link of
       the destination FI

The cells a source sends are charged to its grants in the order the grants
arrived, and the cells it returns (``ret_total`` of its STATUS entries) to
the oldest grant. The grant-to-cell leg and the credit loop are therefore
exact only while no credit is returned, which holds at light load. The
report also gives the requests not yet answered and the cells sent beyond
the grants seen.

Assumptions
-----------

The testbench takes these readings where the specification leaves room:

* Frame cycle 0 is the first cycle in which the logic is out of reset, two
  rising edges after ``rst_n`` rises.
* The first cycle after reset ends is that same cycle, so the APB setup
  phase and the host transfer of the reset tests are presented in it.
* ``PORT_MAP`` is the register of the destination FI, and a multicast copy
  leaves each member on that member's ``PORT_MAP`` entry.
* Multicast packets of one source port, class and group arrive in order at
  each member. Packets to different groups may take different planes, so
  their order is not checked.
* A host that honours the stop vector holds back only packets whose own stop
  bit it sees set, and may still meet ``tready`` low for a few cycles while
  the input slice waits on a splice or a close. The tests allow 16 cycles in
  a row.
* The time by which the other sources of a destination regain their rate
  after a source dies is the link silence timeout (48 cycles), the reclaim
  time (``QUIET_TIME``), one ``REFRESH`` for the REACH entries, and 2,000
  cycles for grants and cells to cross the fabric.
* A unicast destination is compared as the whole 12-bit ``dest`` field.
* An FI's session with a peer is UP from the first addressed entry without
  flags that it sends to that peer, since no other state sends one.
* A link leaves DOWN with the first HELLO entry it sends that shows it
  TRAINING or UP.
* Cells in flight toward an FI are the intact unicast cells that the link
  models passed into the planes toward it, less those they passed out of
  the planes into it. Cells that a link model drops or cuts are not
  counted, and neither are cells that a PE drops.
* The transit bound of the double restart test is its session entry delay
  plus 150 cycles for the rest of an entry's path at that test's load.
* The bytes of a cell beyond its last data chunk have known values, because
  they are covered by the cell CRC.
* In the fairness target, 2% is taken relative to each source's weight share.
* In the second isolation case, the hotspot is in a class of its own, since
  flows of one class to one FI share that FI's egress. In the main case every
  flow to the hot FI counts as the hotspot, because its four host ports are
  one destination and all of them drain slowly.

Cases from the second review
----------------------------

The cases below come from a second reading of the plan (``R2`` in the review
table). Each has its test, or the test that it will get once its feature is
built.

.. list-table::
   :header-rows: 1
   :widths: 12 48 40

   * - Case
     - Test
     - Status
   * - R2-1
     - Power one FI off (hold its reset) and send multicast to groups that do
       not contain it. Every member must receive its copies.
     - ``fabric_mcast_fi_off``. Known issue, multicast is not built.
   * - R2-2
     - Ten 39-cell segments queued at once to one destination, then 64
       sources with 39-cell packets at the head. Grants end on segment ends
       and every packet completes.
     - Grants on step ends are checked in ``fi_voq_sched_random`` and
       ``fi_credit_random``. ``fabric_cex_whole_segment`` checks every GRANT
       total against the requested segment ends with 39-cell segments from
       four sources under a full limit. The form with ten queued segments
       and 64 sources is not written.
   * - R2-3
     - Stop one FI for good while it holds most of a destination's pool. The
       destination reclaims the credit after the quiet time and other sources
       regain full rate.
     - ``fabric_fi_power_off``, and the credit model (``make model``).
       Known issue, the reclaim is not built.
   * - R2-4
     - A PE loses its outputs to eight FIs while a source sends only to them.
       No plane queue passes its bound.
     - ``fi_voq_sched_room`` and ``fi_spray8_bound``.
   * - R2-5
     - A host port alternates packets to a hot FI and an idle FI. The idle
       destination keeps 99% of its rate.
     - ``fabric_stop_honoured`` and ``fabric_stop_ignored``, with
       ``fabric_voq_port_share`` for the shared buffer. Known issue, the FI
       has no stop output and its buffer is split by host port.
   * - R2-6
     - Stall the host ports with unicast at its limit, then send 54-cell
       multicast segments on every plane. No cell is lost.
     - ``fabric_mcast_egress_stall``. Known issue, multicast is not built.

PE top testbench
----------------

The PE top testbench (``dv/pe_top``) checks one ``ats_pe_top`` at its ports,
at ``NUM_LINKS`` 4 (``PE_CELLS`` 256), 16 (``PE_CELLS`` 1,024) and 64
(``PE_CELLS`` 4,096). An FI
model sits on every link and speaks the plane link at the PCS: it trains with
HELLO entries, sends a control beat in its own control slot and cells in the
data slots of its phase, and builds every cell and control beat bit by bit as
the interface specification defines them, with the end-to-end cell CRC and
the control beat CRC. The link models of the fabric testbench
(``ats_fab_lane``) carry every beat in both directions and take a link down
by holding its lock low, and the fabric APB master programs the PE. The
reference model and the tests were written from the specification alone.

.. list-table::
   :header-rows: 1

   * - Part
     - Files
     - What it does
   * - Top
     - ``tb_pe_top.sv``, ``pe_top.f``, ``pe_top16.f``, ``pe_top64.f``,
       ``pe_top64_sim.f``
     - The PE, one link model per direction of every link, and the PE's
       frame counted from its reset. The builds at 16 and 64 links define
       ``ATS_PE_TOP_LINKS``. At 64 links Verilator reads ``pe_top64.f``,
       which adds its configuration file ``pe_top64.vlt``, and the
       four-state simulator reads ``pe_top64_sim.f``, which leaves it out
       because only Verilator can parse it.
   * - FI model
     - ``ats_pe_top_pkg.sv`` (``ats_pe_fi_model``)
     - Link state (DOWN, TRAINING, UP on the second good HELLO, DOWN on
       lock loss or 48 silent cycles), HELLO and PAUSE in every
       control-slot beat after up to three addressed entries, extra control
       beats in idle data slots, and cells started only in its phase slots
       while UP. Unicast and multicast cells take turns. A multicast segment
       is wanted once it is queued, its PAUSE entries carry the wanted count
       and the cells sent with each segment's first cell, both restarted at
       zero when its link leaves UP, and a segment starts only when the last
       ALLOW total covers it. Received
       HELLO, REACH and ALLOW entries are checked and kept, and each of
       the PE's four link-local entries must arrive again within
       ``REFRESH`` plus 49 cycles while the link is UP.
   * - Reference model
     - ``ats_pe_top_pkg.sv`` (``ats_pe_scoreboard``)
     - Watches both PCS ports of every link. It decides for each cell that
       reaches the PE whether the header check drops it, whether its output
       is not UP, or on which output it must leave, and for each multicast
       segment the outputs of its group's members. It checks every cell that
       leaves, bit for bit, in order per input, output and class, multicast
       segments whole and one at a time per output, and every addressed
       entry in order per input and destination FI. It counts what every
       counter must read.
   * - Environment and tests
     - ``ats_pe_top_env_pkg.sv``, ``ats_pe_top_tests_pkg.sv``
     - Reset, initialization, configuration, traffic patterns, link faults,
       the drain and the final counter check.

Every test resets the PE and makes an APB read in the first cycle after
reset, checks ``ID``, ``PARAMS`` and the reset values it relies on, waits
for ``INIT_DONE``, reads every route entry, writes ``NODE_ID`` (plane 5),
``REFRESH`` (256 cycles, so that the reach checks settle quickly),
``LINK_CFG`` with ``CHECK_PEER`` set, ``ERR_ENABLE`` and ``CTRL.ENABLE``, and
waits until every link reads UP at both ends. After the traffic it drains,
takes every link down so that no beat is in flight, and reads every link
counter, ``HDR_DROP``, ``ENTRY_DROP`` and ``ERR_STATUS`` against the model,
then clears ``ERR_STATUS`` and checks ``irq``. The ``counters``,
``thresholds`` and multicast tests also read ``OUT_CELLS``, ``OUT_REFUSED``
and ``OUT_FULL_DROP``. Cell ids sit in the first word of payload chunk 0, so a
cell names itself on any link. An offered load is the chance that an FI
queues a cell in each of its phase slots. The seed is fixed by ``+seed``,
``+aligned`` starts every FI frame in the same cycle, and a cycle watchdog
(``+max_cycles``, 60,000 by default) fails a test that hangs. Every bound
checker of ``dv/checkers/checkers.f`` and the top port checkers are bound.

At every data slot of an output that is UP, the model checks that the output
sends a cell beat whenever it holds a unicast cell whose beat 0 reached the
PE 50 or more cycles before. The ``one_permutation`` test judges the same
rule once per phase slot of the output instead, and counts the slots. An
output that starts no cell in a phase slot stays idle until its next phase
slot, so the slot breaks the rule when its oldest cell reaches 50 cycles by
the last data slot before that (7 cycles on, or 8 across the control slot).
The error gives the cell's age at the phase slot. The tests that load every
output to the link rate also require each output to send at least 97% of
four cells per frame over their window. The results below were seen in Verilator and in the
simulator.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
     - Result on this release
   * - ``pe_top_unicast_all_4``, ``_16``
     - Every input sends unicast at the link rate to every output in turn,
       in random classes. No cell is lost, order holds, no output idles
       while it holds an old cell, and every output keeps 97% of its rate.
     - Passes.
   * - ``pe_top_permutation_4``, ``_16``
     - Every input sends at the link rate to one output each, with all FI
       frames aligned, through the identity, reverse, shifts by one, by half
       and by eight, and a random permutation, without a drain between them.
       The idle rule and the 97% rate hold in every permutation.
     - Passes.
   * - ``pe_top_permutation_64``
     - One random permutation from the first cell on, FI frames offset at
       random, random classes, and a cell from every input in every phase
       slot of its own frame for 9,000 cycles, then the drain. Every FI
       must have sent in each of its phase slots, every output must keep
       97% of its rate over the window less its first two frames, and the
       idle rule is judged in every phase slot of every output from the
       first cell to the end of the drain. The log gives the number of
       phase slots checked, the oldest cell held at any of them and the
       worst slot that broke the rule, and the test fails if none was
       checked. It runs in the four-state simulator alone, which compiles
       the 64-link build in about 2 s and runs the test in about 12 s.
     - Passes. At seed 35 it checks 72,584 phase slots, and the oldest
       cell held at any of them is 35 cycles old. Seeds 1 to 40, run from a
       test list of their own, pass with 33 to 36 cycles.
   * - ``pe_top_unicast_all_64``, ``pe_top_link_down_64`` and their
       ``_sim`` lines
     - The unicast and link-down tests above at 64 links (link 62 held
       down). The plain lines build ``pe_top64.f`` in Verilator and run in
       ``make regress``. The ``_sim`` lines run the same tests at the same
       seeds in the four-state simulator through ``pe_top64_sim.f``, in CI.
     - Pass. The ``_sim`` lines take about a minute each. The Verilator
       lines took about three minutes each after a build of 1,092 s, run
       at the lowest priority beside a CI run.
   * - ``pe_top_entries_4``, ``_16``
     - Cells at the link rate and one addressed entry per frame from every
       FI, to every destination in turn, with 5% of entries to a destination
       without a route. The route of the last FI is removed and restored
       while no traffic is in flight. Every entry arrives in order at its
       destination's output, every pair of input and destination is seen,
       the unrouted entries count in ``ENTRY_DROP`` and field 6, and the
       REACH entries follow the route.
     - Passes.
   * - ``pe_top_latency_4``, ``_16``, ``_64_sim``
     - One unicast cell at a time from each of the first eight inputs to
       outputs of eight phases, with every FI frame stepped back through
       all 33 offsets, then entries of the four addressed types from every
       input to outputs of their own, 37 cycles apart, and bursts of four
       entries from one input. The shortest cell and entry latency at the
       PCS ports must equal the figures of the PE design note (Latency),
       given by ``+cell_latency`` and ``+entry_latency``. The 64-link line
       runs in the four-state simulator.
     - Passes, the 4- and 16-link lines in Verilator and the 64-link line
       in the four-state simulator.
   * - ``pe_top_header_drops_4``, ``_16``
     - Random unicast at 70% load with 8% of cells of type 0 or 3, a
       destination with bits 11:6 set, a destination without a route entry,
       a route entry made invalid, and a valid route entry naming link 63.
       A few cells and control beats carry a bad CRC, and a table command
       names table 7. ``HDR_DROP``, fields 4 and 7, ``TBL_STATUS.ERROR`` and
       ``ERR_STATUS`` bits 0, 2 and 6 are checked.
     - Passes.
   * - ``pe_top_link_down_4``, ``_16``
     - Full-rate traffic to every output, then link 2 (or 14) held down for
       900 cycles at both ends and brought back. Only cells to or from that
       link around the fault may be lost, cells to it while it is DOWN count
       in field 9, REACH drops and restores the FI, and the rate of every
       output recovers.
     - Passes. An earlier form of the stimulus at 4 links made the link
       transmitter checker's elastic bound fire in the PE link that lost
       its lock while it sent a cell.
   * - ``pe_top_counters_4``, ``_16``
     - Random traffic with header failures, bad CRCs, bad control beats,
       unrouted entries and one link taken down, then every link counter,
       chip counter and per-output, per-class counter.
     - Known issue. ``OUT_CELLS`` of the output that is taken down reads
       one more than the model in one class, and at 16 links field 9 of one
       input reads one above the model's range. Neither is traced yet.
   * - ``pe_top_mcast_4``, ``_16``
     - Unicast at 40% load with multicast segments of 1 to 8 cells from
       every FI to groups of one FI, two FIs, two other FIs and every FI.
       Every copy leaves every member's output whole and in order, or is
       refused whole and counted in ``OUT_REFUSED``, and refused cells must
       stay under a tenth of the multicast cells delivered.
     - Passes.
   * - ``pe_top_mcast_no_allow_4``, ``_16``
     - ``MCAST_CAP`` set to 8 and a 12-cell segment sent to every FI, which
       no allowance can cover. No copy may leave, field 11 of the input and
       ``ERR_STATUS`` bit 8 count it, and segments of up to 4 cells from
       another FI within its allowance still arrive.
     - Passes.
   * - ``pe_top_mcast_pause_4``, ``_16``
     - FI 0 sends segments of up to 16 cells in class 2 to a group of FIs
       1 and 2, with class 2 unicast to every output at 40% load. FI 1 pauses class 2
       while a segment is open on its output. That segment must finish
       within 600 cycles, no new class 2 segment may start on output 1 from
       66 cycles after the pause reaches the PE, unicast of class 2 must go
       on, and every copy the paused output did not refuse arrives after the
       resume. Field 12 counts the two pause changes.
     - Passes.
   * - ``pe_top_thresholds_4``, ``_16``
     - ``ALPHA`` shifts 1 for class 3 and 3 for class 4. Every input but
       input 0 floods output 0 in classes 3 and 4, and input 0 sends to
       output 1 at the link rate. Output 0 must refuse cells of both classes,
       each counted in ``OUT_REFUSED``, output 1 must refuse none, and no
       cell may be lost for a full buffer. Every 16 cycles no class queue of
       output 0 may hold more than the free rows shifted by its ``ALPHA``
       field, and no cell may be refused while its queue is clearly below
       that, both with a slack of ``8 + NUM_LINKS`` cells. The slack covers
       the two to nine cycles between a cell's beat 0 and its admission,
       in which every input can add a cell that the stale count does not
       yet show, and the rows being written or read.
     - Passes.

   * - ``pe_top_one_permutation_4``, ``_16``
     - The test of ``pe_top_permutation_64`` at 4 and 16 links, with the FI
       frames offset at random by the seed, so that the idle rule is judged
       in every phase slot where the links' turns do not line up.
     - Passes.
   * - ``pe_top_plane_down_4``, ``_16``, ``pe_top_plane_down_long_16``,
       ``pe_top_plane_down_pause_4``, ``pe_top_plane_down_64_sim``
     - Every input floods outputs 0 and 1 with unicast in classes 0 to 5,
       and every FI sends segments of 1 to 40 cells in classes 2 and 3 to
       groups of every FI, of FIs 0 and 1 and of FI 1 and the last FI, which
       holds the multicast pool at its cap. Refusals are allowed. Twice, the
       inputs are stopped between cells and segments, every link goes down
       at once while output 0 holds at least 16 unicast cells in three or
       more classes, for 1,500 cycles (10,000 in the long line), and the
       flood resumes as soon as the links are UP again. ``OUT_REFUSED`` of
       every output and class is read after the second return. Its rise
       over the last flood must be at least the cells that the model found
       refused, which counts every unicast cell and copy that never left, and
       at most that plus the cells that may have been lost in the first 40
       cycles after the return. After the
       drain, only the threshold phase and the pool check's copies may be
       refused. The tail
       of the test checks the multicast pool (every FI must be granted its
       share when ``MCAST_CAP`` equals the sum of the shares, and again when
       the shares add up to every row of the buffer and the cap lies above
       it), sends unicast at 60% load in classes 0 to 5 beside class 2
       multicast at the cap, in which every unicast refusal must find its
       queue no more than ``8 + NUM_LINKS`` cells below the lowest
       threshold it can have had (free rows counted as the rows no unicast
       cell held, less the multicast cap), repeats the checks of
       ``pe_top_thresholds``, checks the class shares of output 0 (next row),
       runs a random
       permutation at the link rate with the idle rule judged in every phase
       slot, and ends with random unicast at 45% load and multicast in every
       class, with one segment queued on every FI, which every FI must send.
       In the pause line, one FI changes its pause of classes 2 and 3 every
       250 cycles of the flood.
     - Passes at 4 links and in the long line. Known issue at 16 and 64
       links and in the pause line (known issues). The 64-link line runs in
       the four-state simulator alone, in about 70 s.
   * - ``pe_top_output_flaps_4``, ``_16``, ``pe_top_output_flaps_long_16``,
       ``pe_top_output_flaps_64_sim``
     - Random unicast at 45% load in every class and multicast to every FI.
       Six times, a random output is flooded for 250 cycles (120 above 8
       links) by every other input with unicast and with segments of up to
       16 cells to a group of that FI alone, and its link then goes down for
       200 to 1,500 cycles (3,000 to 5,000 in the long line) while the others
       keep sending to it. Each flap must find at least 8 unicast cells in
       three or more classes queued on the output, and one flap at least a
       multicast copy. Outside the flooded output and the outage, nothing
       may be refused, lost or reordered, and cells sent to the output while
       it is down count in field 9. The multicast pool, mixed traffic,
       threshold, class share and permutation checks of the plane outage
       test follow the flaps. For the class shares, ``OUT_WEIGHT0`` to ``5``
       are set to 1, 2, 3, 4, 1 and 2, every input but input 0 floods output
       0 in classes 0 to 5, and over 4,000 cycles (2,000 above 8 links) each
       class must send its weight's share of output 0's cells within 17
       cells.
     - Passes at 4 links and in the long line. Known issue at 16 and 64
       links (known issues). The 64-link line runs in the four-state
       simulator alone, in about 80 s.

The PE top testbench takes these readings where the specification leaves
room:

* A unicast cell whose CRC is bad is never also sent with a header that fails
  the check, because the PE chapter checks the header of a good cell while
  the check happens at beat 0. The model counts such a cell only as a CRC
  error.
* ``OUT_CELLS`` counts a cell when its beat 0 leaves the PE. On an output
  whose link is taken down, one cell more may count, handed to the link in
  the cycles before it left UP and never seen at the PCS.
* A route entry is changed only while no cell or entry is in flight, since
  the order of a table write against traffic is free.
* Cells that reach the PE for an output from the cycle its lock drops until
  that output reads UP again, and cells queued for it, may be lost. Cells
  that reach the PE from eight cycles after the lock drops until the lock
  returns must count in field 9 of their input, unless their CRC is bad.
* A pause takes effect for segments that start 66 cycles (two frames) or
  more after the PAUSE entry reaches the PE.
* Field 9 counts at the input link. The PE chapter lets a route drop of an
  entry leave ``ERR_STATUS`` bit 3 clear, while the register table sets it
  for every dropped entry, so that bit is not judged when entries were
  dropped.
* A multicast copy refused at a threshold is refused whole.
* An FI may wait for a grant while other links are granted first. The
  multicast tests give each other link a turn of three times 2,048 cycles,
  shared by as many links as ``MCAST_CAP`` holds longest segments (127
  cells, a cap below 127 counting as 127), plus 2,000 cycles, for a source's
  first grant, the pause test waits as long for a segment to be open on the
  output it pauses, the drains of both wait as long, and they require only
  that every FI has sent its segments by the end of the drain. These are
  time limits, not the PE chapter's bound, which ``pe_mcast_wait_64``
  measures.
* A segment's copies are expected only once its last cell has reached the
  PE, and the PE holds a segment back until then, so the drain also waits
  until no segment is arriving on a link that is not lossy.
* A segment that an FI started less than 128 cycles before it received a
  lowered ALLOW total may have been dropped for lack of allowance. Such a
  segment may be sent by no output and count in field 11, or be sent to
  every member.
* A segment's members are looked up soon after its first cell arrives. An
  output that is not UP in the test's view, or came back less than 40
  cycles before, when the first cell arrives or when the segment closes
  may or may not take a copy. Such a copy may be missing or cut short, but
  it starts with the segment's first cell and skips no cell.
* A copy being sent when its output leaves UP is never resumed, so the next
  multicast cell on that output after the outage must start a segment.
* A cell or copy queued for an output that leaves UP may have been refused
  before, so ``OUT_REFUSED`` may read up to those cells above the model.
  Cells queued before an outage that leave after the link is back are
  accepted as cells that may be lost.

Run them with::

    python3 scripts/run_tests.py --filter '^pe_top_' --sim both

Continuous integration
----------------------

CI runs ``.ci/run``, which installs the Debian packages that the checks use
(make, python3, g++ and ccache), keeps the compiler cache in
``$HOME/.cache/ccache`` and runs ``make ci`` on every core of the machine.
``make ci`` fails if any of its steps fails. Every step runs even when an
earlier one has failed, except the mutants, which need the tests to pass.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Step
     - Target
     - What it runs
   * - Lint
     - ``make lint``
     - Verilator ``-Wall`` and slang on every shipped build.
   * - Tests
     - ``make test``
     - Every test of ``dv/**/tests.txt`` in Verilator, and the tests of
       `Four-state runs`_ in the simulator as well. With
       ``CI_COVERAGE=1`` every Verilator build has line and branch
       coverage.
   * - Elaboration
     - ``make elab``
     - The synthesis tool's check of every shipped build for latches,
       combinational loops and undriven or multiply driven nets.
   * - Coverage
     - ``scripts/coverage.py``
     - Only with ``CI_COVERAGE=1``: the line and branch figures of every
       unit from the data of the tests (see `Coverage`_). The default CI
       run leaves it out, because the coverage builds and runs took the
       run toward the CI limit (see `Run time`_).
   * - Proofs
     - ``make formal``
     - Every proof folder under ``formal``. A proof has 600 s
       (``FORMAL_TIMEOUT``) and a folder 1,800 s. A proof stopped at its
       limit is undecided and fails. The proofs take one core and run
       beside the other steps.
   * - Mutants
     - ``make mutants``
     - Every row of ``dv/mutants/mutants.tsv`` (see `Mutants`_).

``make regress`` runs every test in every simulator that its line allows,
and is not part of CI.

``make ci`` stops at the start when its build folder has less than
``CI_MIN_FREE_GB`` (15 GB) free. That holds the compiler cache, which
``.ci/run`` bounds at 5 GB (``CCACHE_MAXSIZE``), the objects of the
Verilator builds in progress, the compiled designs of the four-state
simulator and the builds of the mutant copies. In the clean-clone CI run
the compiled designs of the four-state simulator took 2.4 GB together (the
fabric's 1 GB), which the runner now deletes as it goes, and the proofs'
folders 81 MB, since each proof clears its own before it starts. Each
step's closing line gives the free space left. The closing line of the tests (``N passed, M
failed``) is the last line of the run, also when a step stops the recipe,
and a run whose tests left no result ends with ``0 passed, 1 failed``.

Test lists
~~~~~~~~~~

Each line of a ``tests.txt`` names a test, its top and its filelist, and
then takes these optional keys:

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - Key
     - Default
     - Meaning
   * - ``sims``
     - ``verilator,sim``
     - Simulators the test can run in, all of which ``make regress`` uses.
   * - ``ci_sims``
     - see below
     - Simulators that ``make test`` and CI run the test in, a subset of
       ``sims``, or ``none`` for a test that only ``make regress`` runs.
   * - ``plusargs``
     - none
     - Arguments of the run, quoted.
   * - ``known``
     - none
     - The reason the test fails. Its failure is reported as a known issue
       and does not fail the run.
   * - ``fails``
     - none
     - With ``known``, a regular expression (Python syntax) that gives the
       listed failure. The failure is then known only if the run has at
       least one error line and every error line matches the expression.
       Any other error line, a run without one and a time-out fail the test.
   * - ``timeout``
     - 300
     - Wall-clock limit of one run in seconds. A four-state run has 120 s
       more for its compile.
   * - ``opt``
     - ``-O1``, with ``-O0`` for code run once
     - C++ optimization level of the test's Verilator build, for a build
       too large to compile at the default (the PE top at 64 links). Every
       test of one build must give the same level.
   * - ``netlist``
     - 0
     - 1 for a test whose filelist holds a synthesized netlist, which the
       four-state simulator then runs with the cell models' timing blocks
       off (see `Gate-level runs`_).

An error line is one that starts with ``ERROR`` or ``FATAL`` (after the
cycle number in brackets, if any) or that the simulator's failure pattern
matches. The lines that only close a failed run are left out: those holding
``TEST FAILED``, those that give the number of errors (``failed with N
errors``) and Verilator's ``Verilog $stop`` that follows them. A ``known``
line without ``fails`` takes any failure as the listed
one. ``python3 scripts/run_tests.py --self-test`` checks these verdicts on
made-up logs and exits non-zero on a wrong one.

Without ``ci_sims``, CI runs a test in Verilator when ``sims`` allows it. A
test listed for the four-state simulator alone runs there in CI, unless a
test listed for Verilator has the same top, filelist and plusargs, which
then stands for it. A known failure whose build or run is long may be left
to ``make regress`` with ``ci_sims=none``, when the known issues say so with
the reason. ``python3 scripts/run_tests.py --list`` shows both sets for
every test.

Builds
~~~~~~

A testbench configuration is a top and a filelist, and the filelist holds
the defines. The runner builds each configuration once per simulator and
runs all of its tests on that build. The four-state simulator compiles a
configuration in the first test that needs it and keeps the compiled design
for the other tests (``SIM_CACHE``).

Builds and runs share one pool of job slots, as many as ``-j`` (every core
by default). A Verilator build holds one slot, and its make takes further
compile jobs from the pool, so a build that is the last one left uses
every slot that no test holds.

The runner orders its work by the processor times of an earlier run, kept
in ``dv/run_times.tsv``. Verilator builds start first, ordered by the work
that each one unlocks (its own time and that of its tests). The runs follow,
longest first, so that the short ones fill the cores at the end. A run is
handed to a job slot only once its build is done, and a four-state run once
the first run of its testbench has compiled the design, so no slot waits on
a build. A test missing from the table counts as a tenth of its time limit,
and a build by the size of its sources. To refresh the table, copy the
``times.tsv`` of a full ``make test`` over it.
``python3 scripts/run_tests.py --ci --plan -j N`` runs nothing and plays
the schedule of ``make test`` on the table, for its processor time and its
wall time on N cores.

Every model is compiled at ``-O1``, and at ``-O0`` for the code that runs
once at start (``OPT_SLOW``). The configurations named in
``UNOPTIMIZED_BUILDS`` of the runner are compiled at ``-O0`` throughout,
because their tests run briefly against their build (see `Run time`_).
Verilator writes a testbench's initial process as one coroutine, which it
cannot split into smaller functions, and the compiler's time grows quickly
with the length of a function. A model file that holds such a process of
more than 20,000 lines (``LONG_PROCESS_LINES``) is therefore compiled at the
``OPT_SLOW`` level, with the precompiled header of that level. The fabric
chips are built as hierarchical blocks (see `Running the tests`_).
The compiler cache (``CCACHE_DIR``, or ``build/ccache``) is shared by the
tests, the coverage builds and the mutants.

The runner writes ``times.tsv`` to its output folder, with the wall and
processor seconds of every build and every run and the disk space that a
build took. Before its summary it prints the processor time of the builds
and runs of each kind and the longest of them, so that a CI log shows where
the time went. A finished Verilator build keeps its binary and log alone, a
failed one its log, and the four-state simulator's compiled design is
deleted once the last run of its testbench has ended. A fabric build takes
about 0.8 GB before that, and the compiled fabric of the four-state
simulator about 1 GB.

Mutants
~~~~~~~

Each row of ``dv/mutants/mutants.tsv`` is a deliberate test bug, planted in
a copy of the RTL. A run tries the test that killed the row last
(``dv/mutants/kills.tsv``, written by ``make mutants
MUTANT_ARGS=--record``) and, if that test does not kill it, the other tests
of the row's filter, the unit's own tests first, until one does. The tests
of one testbench configuration run on one build of the copy, shortest
first, and the copy's build is deleted after each. A build failure, a
wall-clock time-out or a fault of the runner is no kill, and a row whose
run fails for such a reason fails the step with it. Rows start costliest
first, by the times of ``dv/run_times.tsv``. Each row's line gives its wall
and processor time. ``make mutants`` runs every row of the table, and CI
runs it with ``--no-baseline``. You can run some rows alone with
``MUTANT_ARGS="--id 13,42"`` or ``MUTANT_ARGS="--units link"``.

Rows are only added, and a row stays in the table when its line changes.
The runner finds a moved line by its text. When the line is gone, the same
fault is put on the line that now does the same job, in a new row with the
same test filter. An id is given once, with one exception: id 30 named an
output scheduler row until that row was dropped, and was then given to the
statistics counters' reset row, which is kept under it.
``python3 scripts/mutants.py draw --kind control`` draws rows of one kind
for a unit whose rows of that kind are gone.

The tests below were written for rows that had survived. Each checks a rule
of the specification that the row breaks, and passes in both simulators.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Rule checked
   * - ``fi_packer_close_stream``
     - An idle close waiting behind a stream of one-transfer packets on its
       port comes within ``IDLE_CLOSE`` + ``N_Q`` + 11 cycles of its packet
       end (Packer and VOQ buffer, Idle close).
   * - ``pe_out_sched_phase_hold``
     - An output whose buffer is not ready in some of its phase slots still
       takes one cell per eight data slots, with the turn it saved (Plane
       element, Cells).
   * - ``link_local_count``
     - With ``tx_local`` held, a link-local entry is sent again only once it
       is urgent, or in the control beat right after one that held it, also
       when it went in an extra control beat (Plane link
       behaviour, Control beat contents).
   * - ``fabric_registers_unmapped``, and the data checks of ``csr_fi``
       and ``csr_pe``
     - A read of an unmapped address returns zero with ``pslverr`` high
       (Registers), at the ports of every FI and PE top and of the CSR
       block. Row 45 returns all ones there. The APB checker's
       ``a_error_read_zero`` checks the same rule on every refused read of
       a top or the CSR block.

Every mutant that its tests do not kill is listed in
``dv/mutants/survivors.tsv`` with its state and reason.

.. list-table::
   :header-rows: 1
   :widths: 15 45 40

   * - State
     - Meaning
     - Judged by ``make mutants``
   * - ``waived``
     - Harmless by the argument given. At most two rows of the table may
       be waived.
     - Passes when the row survives its tests.
   * - ``known``
     - A weakness of the tests, listed in the known issues until a test
       kills the row.
     - Passes when the row survives its tests, and counts as a known
       survivor.
   * - ``proved``
     - Equivalent to the original RTL, by a proof in ``formal/mutants``.
     - The proof runs in place of the tests, and the row counts as proved
       only when the proof passes in that run. A difference, a proof that
       gives no answer and a proof stopped at its limit each fail the step.

The step ends with a line of counts, such as ``mutants: 41 rows, 37
killed, 4 proved, 0 waived, 0 known survivors, 0 failed``, and fails when
the last count is not zero. A row that is killed while it is listed as a
survivor is noted, so that the list can be brought up to date.

``formal/mutants/prove.py`` builds a proved row's mutated copy from its
table row, as a test run does, so no mutated source is stored. It flattens
the original and the copy with Yosys and has the equivalence checker
compare them from reset with registers free (``MUTANT_EQUIV_COMMAND``, see
Tools, Files), so a register of the copy may hold other values than
the original's as long as every output agrees. ``formal/mutants/proofs.tsv``
gives the top at which each row is compared, its filelist and its
parameters. A proof has 1,200 s (``MUTANT_PROOF_TIMEOUT``), twice the
longest proof seen on a loaded machine, and the same limit is the
checker's own time budget.

.. list-table::
   :header-rows: 1
   :widths: 8 30 17 45

   * - Row
     - Compared at
     - Size
     - Note
   * - 13
     - ``ats_fi_voq_sched_seg``
     - ``NUM_FI=4``, ``NODES=64``
     - At the default size the checker gives no answer within its limit.
   * - 16
     - ``ats_mutant_credit_entry_view``
     - ``NUM_FI=4``
     - The view shows ``taken_wr_data`` of the entry path only while
       ``taken_wr_valid`` is set, as the grant path reads it. The entry
       path alone differs at its ports, because the bypass flag's reset
       value reaches ``taken_wr_data`` while ``taken_wr_valid`` is low. At
       the default ``NUM_FI=64`` the checker gives no answer within its
       limit.
   * - 17
     - ``ats_fi_spray_mcast``
     - default
     - The guard counts the other way round through the same number of
       cycles, so only a check with registers free can pass.
   * - 26
     - ``ats_fi_egress_pack``
     - default
     -

The rows below left the table or were changed in the past. Rows 1, 2, 15
and the first row 30 were dropped when their lines were gone, with no
result recorded for any of them. Rows 1, 2 and 15 have come back as rows
42 to 44, and the fault of the first row 30 is row 33 today. Row 28 was
dropped when its line was gone and its fault is row 46.

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Row
     - Original fault
     - What became of it
   * - 1 (link)
     - ``up && send_active_q`` made ``||`` in the transmitter's choice of
       a cell beat
     - Dropped when the transmitter lost its cell store. Back as row 42 on
       ``send_next``, which now plans the next beat of a cell. Killed by
       ``link_train``.
   * - 2 (link)
     - ``in_valid_i1 && in_beat_i1 == LAST_BEAT`` made ``||`` where the
       transmitter stored a cell's CRC at its last beat
     - Dropped with the same change. The packer now writes the cell CRC,
       and the link takes a cell's finished CRC at its last beat only in
       the receiver's check. Back as row 43 on ``cell_end``. Killed by
       ``link_framing``.
   * - 15 (credit scheduler)
     - ``sweep_flow_q == LAST_FLOW`` made ``!=``, the end of the refresh
       sweep
     - Dropped when the sweep was paced over the refresh interval, which
       never ends it. The sweep now steps while a paced step is due, so the
       fault went on that condition (``tokens_q != '0`` made ``==``) as row
       44. Killed by ``fi_credit_refresh``.
   * - 30, first (output scheduler)
     - ``take || phase_slot`` made ``&&`` where ``picked_q`` was written
     - Dropped when ``picked_q`` became the token count. The same fault on
       the token count's line is row 33, drawn later, so it was not added
       twice. Row 33 is killed by
       ``pe_out_sched_phase_hold``.
   * - 33 to 36, a second set
     - Three rows of the VOQ buffer manager's sub-lists and one of the
       packer's links
     - Drawn under ids 33 to 36 at the same time as today's rows 33 to
       36, and renumbered 37 to 40, with the same faults, when the two
       sets were merged.
   * - 4 (CSR)
     - ``32'(unit_index) == index`` made ``!=``
     - The old text follows its line, which a length check split, with the
       same fault.
   * - 28, 29 (PE buffer)
     - ``queue_link_valid[lane] &&`` made ``||`` where a row group wrote a
       next pointer (28), and as today (29)
     - The test filter was narrowed from ``^pe_buffer`` to
       ``^pe_buffer_(4|16)$`` while ``pe_buffer_64`` failed, and row 29
       followed its line into ``ats_pe_buffer_write.sv``. Row 28 was
       dropped when the buffer took over the choice of the group that a
       next-pointer write goes to, and came back as row 46 on the buffer's
       registered write flag of each group (``link_valid[lane] &&`` made
       ``||``). Rows 29 and 46 are killed by ``pe_buffer_4``.
   * - 7, 19, 27
     - A reset made active-high (``!rst_n`` made ``rst_n``)
     - The text is a bare reset line, so the runner takes the nearest
       reset line of the file. Row 19 now lands on the reset of the node
       RAM's registered copy, which replaced the bank register it named.
   * - 21 (resequencer)
     - As today
     - Followed its line into ``ats_fi_reseq_active.sv`` when the release
       engine was split.

Rows 9, 12 and 21 were listed as known survivors and are now killed by
tests. Row 18 was listed as equivalent by reasoning and was then killed by
the spray tests' check of the plane queue bound, so that reasoning was
wrong, which is why the equivalent rows now carry proofs.

Run time
~~~~~~~~

CI must finish within 30 minutes on eight cores and within 120 minutes on
two, from a clean clone with an empty home folder and a cold compiler
cache. Both limits allow about 14,400 s of processor time, eight cores for
1,800 s or two for 7,200 s.

The figures below were measured on a shared machine of eight cores whose
load average stayed between 18 and 47, so the wall times of single runs
are up to twice their processor times. The processor times are steadier and
are the ones to compare.

.. list-table::
   :header-rows: 1
   :widths: 34 26 40

   * - Part
     - Measured by
     - Result
   * - Clean-clone CI run without coverage, eight cores
     - ``.ci/run`` (``make ci``)
     - Lint 199 s, tests 3,137 s, elaboration 17 s, with the proofs
       (1,016 s of one core) beside them. 20,766 s of user time in all
       (``time``).
       The 50 Verilator builds of the test step took 7,838 s of processor
       time. ``fabric_plane_flap`` failed, so the mutants did not run.
   * - Clean-clone CI run with coverage, eight cores, before the builds
       at ``-O0``
     - ``make ci CI_COVERAGE=1`` (``dv/run_times.tsv``)
     - Tests 4,373 s. Verilator builds 14,198 s of processor time,
       Verilator runs 9,550 s, four-state runs 961 s.
   * - Four-state compile of a testbench
     - the same clean-clone run
     - The first of the eight link tests in the simulator took 6.3 s with
       the compile, and the other seven, on the compiled design, 0.5 s to
       1.4 s.
   * - Mutant step
     - ``make mutants`` on four jobs
     - 1,735 s for the 38 rows, 5,907 s of processor time.
   * - Lint alone
     - ``make lint NPROC=2``
     - 962 s of processor time for its 42 runs, 1,979 s wall.
   * - Fabric build, four planes
     - ``run_tests.py --tests LIST --sim both -j 2``
     - 788 s of processor time in an earlier build. One at
       ``-j 1`` used 624 s, and one with Verilator's functions split at
       2,000 statements 674 s, so the split was dropped.
   * - Fabric coverage build
     - ``run_tests.py --filter '^fabric_one_packet$'`` with
       ``COVERAGE=1``, ``-j 1``
     - 851 s of processor time, 36% more than without coverage. Its run of
       ``fabric_one_packet`` took 53% more, passed, and then crashed while
       Verilator's own main wrote the coverage file (see `Coverage`_).
   * - ``ats_pe_core_tb`` at 16 links without coverage, compiler cache
       off
     - ``verilator`` and the build's make at ``-j 1``, then
       ``pe_core_16``
     - Verilator 59 s of processor time. The compile took 591 s at
       ``-O1`` and 285 s at ``-O0``, and ``pe_core_16`` ran 8.8 s at
       ``-O1`` and 53 s at ``-O0``.
   * - Builds at ``-O0`` without coverage
     - ``run_tests.py --filter`` with ``pe_mcast_wait_64``,
       ``pe_buffer_16``, ``pe_entry_switch_64`` and every ``link_``
       test, ``-j 1``
     - ``ats_pe_mcast_tb64`` 89 s of processor time, ``ats_pe_buffer_tb``
       at 16 links 156 s, ``ats_link_tb`` 82 s and
       ``ats_pe_entry_switch_tb`` 155 s, 482 s in all against 2,344 s for
       their coverage builds at ``-O1`` in the CI run. Their 30 tests
       passed in 135 s, against 52 s.
   * - Mutant rows
     - ``scripts/mutants.py run --id N -j 1 --no-baseline``
     - Row 31, killed by the first test, 18 s of processor time. Row 17,
       then a survivor, ran its 12 tests on two builds at ``-O1`` in 127 s,
       where it had needed a build for each test. Row 18 was killed by its recorded
       test in 27 s on a build whose unchanged objects were in the
       compiler cache, against 32 s for the same build with none. Row 35,
       a survivor, ran its 32 tests on three builds in 148 s, and row 33,
       a survivor, its three tests on three builds in 524 s.
   * - Rows 42 to 44 and the proofs
     - ``make mutants MUTANT_ARGS="--no-baseline --id N,... -j 2"``
     - Rows 42 to 44 were each killed by the first test tried, in 91, 94
       and 261 s of processor time with a cold compiler cache, and in 24,
       24 and 33 s once their killers were recorded and the unchanged
       objects were in the cache. The proofs took 10 s (row 13), 81 s
       (16), 52 s (17) and 401 s (26) of wall time on two threads each.
       By the estimates of ``dv/run_times.tsv`` the tests that rows 13,
       16, 17 and 26 ran as survivors took about 1,850 s of processor time,
       which their proofs now replace.
   * - Row 45
     - ``scripts/mutants.py run --id 45 --no-baseline -j 8``, the row's
       filter narrowed to one test for each run
     - Killed by ``csr_fi`` in 30 s of processor time, and by
       ``fabric_registers_unmapped`` in 410 s, 389 s of it the fabric
       build. In both the APB checker's ``a_error_read_zero`` failed first;
       with that assertion held true in a trial copy of the checker, the
       tests' own data checks killed the row too. ``csr_fi`` is recorded as
       its killer. A one-off run of ``fabric_registers_unmapped`` on the
       fabric built with ``ATS_ASAP7_MACROS`` and the macro models of
       ``rtl/sim`` passed on the RTL and failed on a copy with row 45,
       at the first unmapped read of FI 0, in the checker and in the test.
   * - Whole mutant step
     - ``make mutants MUTANT_ARGS="--no-baseline --record -j 2"``
     - 41 rows in 2,484 s on two jobs of a loaded machine: 3,782 s of
       processor time for the 37 rows that run tests, from 17 s to 498 s a
       row (row 33), and 8, 22, 18 and 76 s for the proofs of rows 13, 16,
       17 and 26. It ended with 34 killed, 4 proved, 0 waived, 3 known
       survivors and 0 failed. The last full step before, on the 38 rows,
       took 1,735 s on four jobs and 5,907 s of processor time.
   * - Fabric build and runs at ``-O1``, eight output groups
     - ``run_tests.py --names fabric_one_packet,fabric_weight_change
       --sim verilator -j 2``, compiler cache off
     - Build 931 s of processor time (1,741 s wall). ``fabric_one_packet``
       57 s, ``fabric_weight_change`` 112 s.
   * - Fabric build with ``OPT_FAST=-O2``
     - the same, with ``--build-timeout 3600``
     - Build 1,817 s of processor time (1,375 s wall, at a load that fell
       from 22 to 2). ``fabric_one_packet`` 40 s, ``fabric_weight_change``
       81 s, 29% less than at ``-O1``, though at a far lower load. A first
       try was stopped by the build limit of 1,800 s at a load of 25 to 42.
   * - Fabric bring-up
     - the ``fabric_one_packet`` run above
     - 21,596 of its 22,749 cycles bring the chips and links up, at about
       400 cycles a second, so every fabric test starts with about 54 s
       of processor time that does not depend on its traffic.
   * - Egress testbench model file with the initial process
     - the file's compile command at each level
     - 185 s of processor time at ``-O1``, 34 s at ``-O0``. The whole
       build took 319 s in the clean-clone run.
   * - Egress testbench with that file at ``OPT_SLOW``
     - ``run_tests.py --names`` with its eleven Verilator tests,
       ``-j 2``, compiler cache off
     - Build 206 s of processor time, against 319 s in the clean-clone
       run. The eleven tests passed in 28 s of processor time, as long as
       their wall time in that run.
   * - Credit scheduler testbench with that file at ``OPT_SLOW``
     - ``run_tests.py --names`` with its 23 Verilator tests, ``-j 2``,
       compiler cache off
     - Build 110 s of processor time, against 216 s in the clean-clone
       run. Its 19 tests passed in 17 s of processor time, against 11 s of
       wall time in that run, since its initial process drives the inputs
       every cycle.
   * - Fabric coverage build and ``fabric_one_packet``
     - ``run_tests.py --names fabric_one_packet`` with ``COVERAGE=1``,
       ``-j 2``, compiler cache off
     - Build 1,075 s of processor time, 15% more than the plain build
       above. ``fabric_one_packet`` passed in 137 s, 2.4 times its 57 s,
       and wrote its coverage file (see `Coverage`_).

The whole of ``make ci`` below is computed from these parts. The test step
comes from ``python3 scripts/run_tests.py --ci --plan -j N`` on a table of
the clean-clone run without coverage: its build lines for the builds, the
wall times of its unit runs (no lower than their processor times), and the
processor times of ``dv/run_times.tsv`` for the fabric and four-state runs,
which that run built without coverage too, with the egress and credit
scheduler figures above. The proofs take one core beside the other steps, which on
two cores adds half their time. The mutants take the measured step's
processor time spread over the cores. By the runner's own estimate on the present times
(``row_estimate`` of ``scripts/mutants.py``), the 37 rows that run tests
now take 9,107 s of processor time, against 9,814 s for the 38 rows
before, and the four proofs add about 540 s of wall time on two threads
each, so the step stays about where it was.

.. list-table::
   :header-rows: 1
   :widths: 30 20 25 25

   * - Step
     - Processor time
     - Eight cores
     - Two cores
   * - Lint
     - 962 s
     - 199 s, measured
     - 481 s
   * - Tests
     - 18,176 s
     - 2,272 s
     - 9,088 s
   * - Elaboration
     - at most 136 s
     - 17 s, measured
     - at most 68 s
   * - Proofs
     - 1,016 s
     - beside the tests
     - 508 s
   * - Mutants
     - 5,907 s
     - 740 s
     - 2,954 s
   * - ``make ci``
     - 26,197 s
     - 3,228 s (54 minutes)
     - 13,099 s (3 hours 38 minutes)

The run stays over both limits, because the test step alone takes more
processor time than either limit allows. Its largest shares are the 50
Verilator builds (7,838 s), the 49 Verilator runs of the fabric
(6,331 s, of which about 2,650 s is their bring-up) and the ten runs of the
VOQ buffer manager at 32,768 cells (2,162 s). Compile settings cannot close
that gap. A lower level for the fabric would cost more than it saves,
because its runs take seven times its build, and ``pe_core_16`` ran six
times as long at ``-O0`` as at ``-O1``. ``-O2`` would save about 1,840 s
of the fabric's runs and cost about 1,790 s more for its two builds, so the
fabric stays at ``-O1``. The open work is listed in the known issues.

Coverage stays off in CI. A coverage build of the fabric took 15% to 36%
more processor time than a plain one, and a fabric run with coverage 2.4
times as long (53% in the earlier build). Over the test step that adds
about 12,000 s, so ``make ci CI_COVERAGE=1`` would take about 80 minutes
on eight cores and 5 hours 20 minutes on two.

Four-state runs
---------------

Verilator has two states and starts every register at a random value. The
four-state simulator starts them at X, so it shows a register that is read
before reset sets it and an X that reaches a control decision. CI runs
these tests in both simulators. The four-state runs of the other tests are
in ``make regress``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``common_reset_sync``
     - The reset synchronizer, which every clock domain's reset passes
       through.
   * - ``link_reset``, ``link_refresh_reset``
     - Link reset in mid-traffic and with the reset refresh interval.
   * - ``link_down_lock``, ``link_down_disable``, ``link_down_silence``,
       ``link_down_crc``, ``link_down_cut``
     - Every way a link leaves UP, which clears the link state while cells
       and entries are in flight.
   * - ``link_crc``
     - Cells and control beats with bad CRCs, the error path of the
       receiver.
   * - ``fi_packer_reset``, ``fi_ingress_reset``, ``fi_voq_bm_reset``,
       ``fi_voq_sched_reset``, ``fi_credit_reset``, ``fi_egress_reset``
     - Reset of each FI unit in mid-traffic.
   * - ``fi_packer_drops``, ``fi_ingress_drops``
     - Packets that break the drop rules at the host port.
   * - ``fi_voq_sched_flush``, ``fi_credit_flush``, ``fi_egress_flush``
     - The flush of a source whose session ended.
   * - ``fi_egress_loss``, ``fi_reseq_loss``, ``fi_reseq_mcast_cut``
     - Cells declared lost, and multicast segments cut by a failed link.
   * - ``fi_session_quiet_drop``
     - A peer that goes quiet and is dropped.
   * - ``fi_session_pair_lost_answer``
     - Two session units, one reset while the other runs, and the
       handshake between them across that reset.
   * - ``fi_spray_link_down``
     - A plane lost under spraying.
   * - ``pe_top_link_down_4``, ``pe_top_header_drops_4``
     - A PE link held down at both ends, and cells that fail the header
       check or carry bad CRCs.
   * - ``pe_top_plane_down_4``, ``pe_top_plane_down_pause_4``,
       ``pe_top_output_flaps_4``, ``pe_top_one_permutation_4``
     - Outputs that leave UP with unicast and multicast queued, and the
       idle rule with the FI frames offset at random.
   * - ``fabric_reset_mid_traffic_sim``
     - Every chip reset at once in mid-traffic, with accesses in the first
       cycle after reset.
   * - ``fabric_reset_fi_alone``, ``fabric_reset_pe_alone_sim``
     - One chip reset alone while the others carry traffic.
   * - ``fabric_loss_cell_drop_sim``
     - Dropped and corrupted cells, with the CRC error counts and error
       bits that they set.
   * - ``fabric_session_lost_answer``, ``fabric_session_late_refresh``
     - Session handshakes of an FI that leaves reset after the others.
   * - ``fabric_quiet_drop_crc``
     - Cells with bad CRCs from a source without a session, and the error
       bits that they must leave clear.

``pe_buffer_64`` is listed for the four-state simulator alone, because its
Verilator build has not been completed, so CI runs it there too.

Gate-level runs
---------------

``make gate`` synthesizes each chip at the size of its testbench, with the
script and libraries of ``make synth``, and runs the tests of
``dv/gate/gate_tests.list`` on the netlists in the four-state simulator. The
cell models have no initial values, so every register of a netlist starts at
X, and a test passes only if reset alone brings the chip to known values.

The top of each netlist is renamed with the suffix ``_netlist``, and a
wrapper in ``dv/gate`` gives it back the ports and parameters of the RTL top.
The PE wrapper takes the name ``ats_pe_top``, so the PE top testbench and
its port checkers read it unchanged. The fabric testbench is built with
``ATS_FABRIC_GATE_FI`` set to the number of the FI that runs as a netlist
(FI 0), and ``dv/gate/ats_fabric_fi_chip_gate.sv`` takes the place of the FI
shell, so the other FIs and every PE stay RTL. Each wrapper holds
``ats_gate_known_chk``, which fails the run on an X or Z in any control
output at every clock edge on which ``rst_n`` is high, and reports the
cycles that it checked.

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Test
     - Netlist
     - Control outputs checked
   * - ``pe_top_mcast_4_gate``
     - ``ats_pe_top``, 4 links, 256 cells
     - ``valid``, ``control`` and ``sop`` of every link beat,
       ``apb_pready``, ``apb_pslverr`` and ``irq``
   * - ``fabric_one_packet_gate``, ``fabric_random_unicast_gate``
     - ``ats_fi_top`` as FI 0 of the fabric testbench
     - ``valid``, ``control`` and ``sop`` of every link beat,
       ``host_fi_tready``, ``fi_host_tvalid``, ``fi_host_tlast``,
       ``fi_host_stop``, ``apb_pready``, ``apb_pslverr`` and ``irq``

You choose the chips with ``GATE_CHIPS`` and the parallel runs with
``GATE_JOBS`` (2 by default), for example::

   make gate GATE_CHIPS=pe:rtl/pe.f:ats_pe_top:NUM_LINKS=4,PE_CELLS=256

A wrapper stops the build when the testbench asks for another size than
the one its netlist was synthesized at.

The gate-level runs are not part of CI. ``make ci`` is already over both of
its time limits (see `Run time`_). The first runs below without the random
unicast test took about 1,600 s of processor time, and their longest path
(the FI synthesis, then the fabric compile and ``fabric_one_packet_gate``)
took about 43 minutes, which is over the 30-minute limit by itself.
``make regress`` runs ``make gate`` after its tests.

.. list-table:: ``make gate`` on a shared machine of eight cores
   :header-rows: 1
   :widths: 40 60

   * - Step
     - Result
   * - PE synthesis, 4 links, 256 cells
     - 392,270 cells, 100,432 of them registers. 123 s of processor time,
       peak memory 1.4 GB, 231 s wall with eight threads at a load average
       of about 33.
   * - ``pe_top_mcast_4_gate``
     - Passes. 15,507 cycles, control outputs known in the 15,503 cycles
       after reset. 98 s wall with the compile, 66 s of processor time.
   * - FI synthesis, 4 FIs, 4 planes, 1,024 VOQ cells
     - 1,325,263 cells, 286,133 of them registers. 716 s of processor time,
       peak memory 4.6 GB, 1,675 s wall with four threads at a load average
       of 25 to 33 (run by hand with the same script and options).
   * - ``fabric_one_packet_gate``
     - Passes. 22,750 cycles, control outputs known in the 22,740 cycles
       after reset. 886 s wall with the compile, 672 s of processor time,
       up to 4.7 GB of memory.
   * - ``fabric_random_unicast_gate``
     - Passes. 128 packets of 64 to 9,216 bytes delivered, control outputs
       known in the 24,030 cycles after reset. 785 s wall with the compile.
       It failed on the netlist before the credit scheduler's decided class
       select was given a reset. That select was X until the first
       decision, and with it the class counts and rooms of the room and
       hold units, which write every selected class each cycle. On silicon
       a power-up value with two classes selected would have merged their
       rooms. The RTL read the X as no class, so only the netlist showed
       it.

Coverage
--------

Every unit must reach 90% of its lines and 90% of its branches over the
unit and fabric tests in Verilator. A unit is a set of RTL files, given in
``scripts/coverage.py``. Each arm of an ``if``, ``case`` or conditional
operator counts as a branch. ``make coverage`` runs the tests of CI on a
coverage build and fails when a unit is under the target. A CI run with
``CI_COVERAGE=1`` takes the figures from the coverage build of its tests
and fails the coverage
step when the figures cannot be read (no data from a run, a database line
not understood, a file of no unit or a unit with no data), and fails it on
a unit under the target once ``COVERAGE_REQUIRED`` is set to 1, which is to
be done when every unit meets the target. The units under the target are
listed in the known issues.

A coverage build of a hierarchical testbench (the fabric's) has a main of
its own, ``dv/coverage/ats_coverage_main.cpp``, in place of the one that
Verilator writes. Verilator's main runs the final step before it writes
the coverage file, and the final step of a hierarchical model deletes its
blocks with their counters. The fabric's coverage run read that freed
memory and crashed after a passing test, and a small hierarchical design
under valgrind showed the invalid reads in the coverage write and a
covergroup bin of 4,231,337,888 hits where 196 had been made. The own main
writes the coverage file first, so lines that only final blocks execute
are not counted.

Files left out of the figures are listed with their reasons in
``dv/coverage/exclusions.tsv``:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Files
     - Reason
   * - ``rtl/sim/``
     - Behavioural models of the SRAM macros, which are not taped out.
   * - ``ats_ram_1r1w_asap7``, ``ats_ram_1rw_asap7``
     - Macro tiling, read only with ``ATS_ASAP7_MACROS`` defined, which
       simulation does not define.

The report (``report.txt`` in the test folder) also gives the hits of every
cover statement, summed over its instances. The cover statements are in the
top port checkers (``ats_top_axis_chk``, ``ats_top_apb_chk`` and
``ats_top_pcs_chk``). The cover points of the fabric tests table (multicast
fan-out, the loss rules, the pause thresholds, the link state transitions,
the session states and the error bits) have no cover statement yet, so they
are not counted from the database.
