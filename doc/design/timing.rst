Timing closure
==============

Both chips run one clock at 450 MHz, a period of 2,222 ps. Every unit must
meet it at the slow corner of ASAP7 (the SS libraries of the RVT cells) with
the constraints in ``syn/constraints.sdc``. Failing paths are fixed in the
RTL, never by a longer period, and the constraints hold no timing exception.

You synthesize a build with ``make synth``, which takes the filelist and top
in ``SYNTH_BUILDS`` and the top's parameters in ``SYNTH_PARAMETERS``. A unit
that is not a shipped top is read through one of the filelists
``syn/synth_*.f``, which list the common library first. For example::

   make synth SYNTH_BUILDS=rtl/pe.f:ats_pe_top SYNTH_PARAMETERS="NUM_LINKS=16 PE_CELLS=1024"
   make synth SYNTH_BUILDS=syn/synth_fi_credit_sched.f:ats_fi_credit_sched SYNTH_PARAMETERS=NUM_FI=64

The worst slack in the table is timed with ideal clocks, wires estimated by
fan-out and no repair, so an unbuffered net of high fan-out is slow. A build
passes only if this slack is not negative and the layout estimate printed
above it also meets the clock. The SRAM macros are used (``ATS_ASAP7_MACROS``).

Results
-------

Every figure below was measured by ``make synth`` with the filelist and the
parameters given. Area is in um2 and slack in ps. Units other than the tops
are read through ``rtl/fi.f`` or one of ``syn/synth_*.f`` with the top named.
The PE top at 16 links, the PE buffer's read arbiter and output and the
spray were measured on the merged RTL, and the VOQ scheduler on the merged
scheduler. Every other unit
was measured on its own branch of the work just before it was merged.

.. list-table:: Units that meet 450 MHz
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells
     - Registers
     - Area
     - Worst slack
     - Worst path
   * - ``ats_link``
     - none
     - 17,806
     - not recorded
     - not recorded
     - 198.5
     - not recorded
   * - ``ats_fi_packer``
     - ``NUM_FI=64``
     - 155,987
     - 26,896
     - 44,544.2
     - 103.5
     - ``b_close_q`` to ``c_idle_expired_q``
   * - ``ats_fi_voq_sched``
     - ``NUM_FI=64 VOQ_CELLS=1024``
     - 123,789
     - 23,825
     - 37,680.9
     - 51.8
     - not recorded
   * - ``ats_fi_voq_sched``
     - ``NUM_FI=64``
     - 132,459
     - 23,945
     - 175,289.8
     - 64.3
     - Engine state to the state macro
   * - ``ats_fi_spray``
     - ``NUM_FI=64``
     - 112,295
     - 30,030
     - 16,752.2
     - 36.8
     - A plane link's local entry to the multicast sent count
   * - ``ats_fi_reseq``
     - ``NUM_FI=64``, 4,096 cells (``syn/synth_fi_reseq.f``)
     - 123,890
     - 19,340
     - 78,120.6
     - 76.7
     - A loaded head's registered cell through its link flag lookup and the
       pick read enable to a node RAM macro
   * - ``ats_fi_egress``
     - ``NUM_FI=64``, 4,096 cells
     - 720,758
     - 148,574
     - 586,951.3
     - 25.6
     - The loss sweep's discard RAM read through the note update to the
       registered cleaning write
   * - ``ats_fi_credit_sched``
     - ``NUM_FI=64``
     - 57,074
     - 10,749
     - 15,843.9
     - 35.3
     - Stage 3 end amount through the decision to a grant's live flag
   * - ``ats_fi_session``
     - ``NUM_FI=64 NUM_PLANES=8``
     - 7,566
     - 1,252
     - 1,040.8
     - 1,128.4
     - The entry scanner's peer through the load of an entry to a ``due_q``
       flag
   * - ``ats_csr`` (FI)
     - ``IS_PE=0 NUM_FI=64 NUM_PLANES=8 VOQ_CELLS=32768``
     - 68,856
     - 18,665
     - 19,138.4
     - 157.5
     - not recorded
   * - ``ats_csr`` (PE)
     - ``IS_PE=1 NUM_LINKS=64 PE_CELLS=4096``
     - 156,100
     - 30,103
     - 31,738.3
     - 42.4
     - not recorded
   * - ``ats_csr`` (PE)
     - ``IS_PE=1 NUM_LINKS=16``
     - 54,883
     - 11,923
     - 13,111.0
     - 101.6
     - not recorded
   * - ``ats_fi_entry_rx``
     - ``NUM_FI=64 NUM_PLANES=8``
     - 18,394
     - 4,593
     - 2,638.7
     - 187.2
     - ``node_id`` through the merge to a merge register
   * - ``ats_fi_entry_tx``
     - ``NUM_FI=64 NUM_PLANES=8``
     - 3,896
     - 769
     - 534.5
     - 116.3
     - Route register through the plane choice and the source turn to the
       route register

   * - ``ats_pe_buffer_read_arb``
     - ``NUM_OUTPUTS=64 LANES=8 CELL_GROUPS=64 ROW_WIDTH=6 STAGES=4``
     - 25,730
     - 664
     - 2,948.8
     - 11.6
     - A port's group through a stage's compares and lane choices to a
       boundary's valid register
   * - ``ats_pe_buffer_output``
     - ``CELL_GROUPS=64 ROW_WIDTH=6 COUNT_WIDTH=13``
     - 15,535
     - 4,276
     - 2,300.0
     - 794.0
     - A multicast head entry through the segment count to the pop port
   * - ``ats_pe_buffer_queues``
     - ``NUM_OUTPUTS=64 LANES=8 PTR_WIDTH=12 COUNT_WIDTH=13``
     - 407,895
     - 43,520
     - 56,842.4
     - 17.4
     - A lane's queue through the queue match and the first cell's select
       to a queue head
   * - ``ats_pe_buffer_alloc``
     - ``CELL_GROUPS=64 LANES=8 STAGES=4 AHEAD=1``
     - 136,211
     - 27,387
     - 21,687.2
     - 22.7
     - A lane's write request through the lane ranks and the group decode to
       a free count
   * - ``ats_pe_buffer_replicate``
     - ``NUM_LINKS=64 LANES=8 PTR_WIDTH=12 QUEUE_DEPTH=8 LANE_SEGMENTS=2064
       OPENS_WIDTH=4``
     - 36,289
     - 2,924
     - 121,419.0
     - 115.4
     - Table ready port to a lookup queue's count

The read arbiter at 64 links meets the clock by 10 ps in the layout
estimate. The row that each lane took travels through the stage boundaries
beside its group, and an output's wait count restarts when its request
stops, not at the choice, which keeps the count off the choice path. The
read arbiter, the output and the queue unit were measured on the present
RTL with ``make synth NPROC=2 SYNTH_BUILDS=rtl/pe.f:UNIT`` and the
parameters in the table. In the output, a class's unicast ready is a
register loaded with the compare as it will stand in the next cycle, and
the queue unit's registered flag of a cell linked is ORed after it, so the
ready adds no cycle. Taken straight from the queue's enqueue flag, that
flag loaded the head and tail enables, and the queue unit missed by
128.0 ps. The layout estimate meets the clock by 7 ps in the queue unit
and by 520 ps in the output.

The flat PE top at 64 links (``make synth``) missed by 297.5 ps, and five
groups of its failing paths lay in the buffer and the output scheduler.
Each is now cut in the RTL (see the PE design note, Queues and Prefetch
and unload):

* A queue count reached every output scheduler's round robin through the
  ready compare (-297.5 ps). The ready of each class is now registered in
  the buffer output, computed a cycle ahead.
* A lane's input reached a queue count through the queue choice and the
  count sum (-228.4 ps). A count is now held as the count before and the
  last change, so the lanes reach a small sum only.
* The registered next-pointer write reached an output's request
  (-117.9 ps) and a queue head (-72.7 ps) through every group's compare and
  forward. Each write's group is now decoded before the register.
* A request's group reached a stage boundary of the read choice through
  some thirty loads (-96.3 ps). Each output now keeps two registered copies
  of the group.

The flat PE top has not been synthesized again with these changes. The
queue unit alone went from -266.0 ps to 22.7 ps, with its lanes' inputs
timed at the ports, and the read arbiter alone from 40.5 ps to 11.6 ps,
because its ports carry 444 ps of input delay where the flat build has the
output's registers with a third of the loads. The buffer with its units
flattened went from -294.3 ps to 64.8 ps at 16 links
(``SYNTH_PARAMETERS="NUM_LINKS=16 PE_CELLS=1024"``, layout estimate from
59 ps to 133 ps). At 32 links (``NUM_LINKS=32 PE_CELLS=2048``, 4.5 GB and
10 minutes with ``NPROC=2``) the next-pointer write into the queues, which
missed by 121.3 ps, now meets, and the buffer misses by 152.9 ps (layout
estimate from 8 ps to 75 ps). Its worst paths there come from its ports: the
route table's entries through one gate of fan-out 40 into the replication
unit's member macros (-85.4 ps before) and a cell start into a group's
write start (-65.3 ps). The allocator's held write groups into the read
choice miss by 33.4 ps, a path that met by more than 40 ps before the read
choice was changed. The buffer was not synthesized at 64 links. The allocator at
64 links is measured with
``make synth SYNTH_BUILDS=rtl/pe.f:ats_pe_buffer_alloc SYNTH_PARAMETERS="CELL_GROUPS=64 LANES=8 STAGES=4 AHEAD=1"``,
and its layout estimate meets the clock by 17 ps. It missed by 102.5 ps in
its candidate search, which looked at all 64 groups from the pointer in one
cycle, and by 140.9 ps once the open flags were registered, because the
search itself, six levels of saturating adders and the choice, took 2.2 ns.
The fixes are listed below. The worst path now starts at the write requests,
which reach the unit through its ports with 444 ps of input delay.

The PE top at 16 links, synthesized flat on the RTL before the multicast
allowance on demand, the one-cycle replication and the fair read lanes, met
the clock by 12.6 ps (1,335,202 cells) and by 10 ps in the layout estimate.
It went from -564.6 ps to 63.9 ps when each counter RAM bank of the CSR got its
own read address register, loaded in the APB setup phase, and the read
choice was split into stages of two read lanes. The class statistics of the
multicast work then took it to -131.9 ps, in a count that added the
events, took off the drain and chose the next drain in one cycle. The drain
choice is now registered and taken off a cycle later. The read choice at 64
links keeps only the picks and one group per earlier lane between its
stages, and went from -107.0 ps to 32.7 ps.

The credit scheduler's layout estimate meets the clock by 4 ps. Its worst
slack moved between 1.9 ps and 70.5 ps over the last small changes to the
holds, so its margin is thin. The holds on shared room first took it to
-100.2 ps, on a path from the stage 3 class through the class hold select to
the report's changed set, until the hold check moved into stage 2. Splitting
the counts, rooms and holds out of the grant pipeline changed no logic, but
the new draw of the netlist missed by 2.0 ps, from the stage 3 flow through
the decision to the count of the report's changed set. With the changed
set's queued bit looked up a cycle early and the class count after a grant
summed alongside the decision, the unit meets the clock by 20.6 ps.

.. list-table:: Units that miss 450 MHz
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells
     - Registers
     - Area
     - Worst slack
     - Worst path
   * - ``ats_fi_voq_bm``
     - ``NUM_FI=64 VOQ_CELLS=1024``
     - 483,460
     - 104,809
     - 436,316.2
     - -25.3
     - Inside the queue unit, ``s1_turn`` through the splice's sub-list
       choice to ``last_tails_q``
   * - ``ats_fi_voq_bm``
     - ``NUM_FI=64 VOQ_CELLS=32768``
     - 569,628
     - 92,395
     - 6,009,522.3
     - -186.1
     - Inside the free pool, a lane's write address register into its
       macros' address pins
   * - ``ats_fi_top`` (``make synth-fi``)
     - ``VOQ_CELLS=1024``
     - 1,863,374
     - 383,070
     - 1,178,058.9
     - -212.7
     - The credit scheduler's stage 3 class register to a flow's live flag
       in its report
   * - ``ats_fi_top`` (``make synth-fi``)
     - ``VOQ_CELLS=32768``
     - 1,939,147
     - 369,282
     - 6,878,138.5
     - -858.5
     - A column's write queue head in the buffer manager through the bank
       choice to a cell buffer bank's row register
   * - ``ats_pe_top``, units kept
     - ``NUM_LINKS=16 PE_CELLS=1024``
     - 1,431,562
     - 331,209
     - 436,731.2
     - -27.5
     - Inside the CSR block, a class counter's flush add into its write word
   * - ``ats_pe_top``, units kept
     - ``NUM_LINKS=64 PE_CELLS=4096``
     - 7,211,037
     - 1,328,731
     - 1,973,156.6
     - -878.6
     - A route table entry, unbuffered into the entry switch's inputs
   * - ``ats_pe_top``, units kept
     - ``NUM_LINKS=32 PE_CELLS=2048``
     - 3,106,132
     - 659,935
     - 902,088.9
     - -127.1
     - A lane's input in the write unit through the queue unit's queue
       choice to a queue count
   * - ``ats_pe_top``
     - ``NUM_LINKS=32 PE_CELLS=2048``
     - 2,880,881
     - 639,473
     - 851,503.8
     - -198.5
     - The write candidate through the lane's group decode to a free count

The egress is measured at 4,096 cells with
``make synth SYNTH_BUILDS=rtl/fi.f:ats_fi_egress SYNTH_PARAMETERS=NUM_FI=64``,
and its layout estimate meets the clock by 7 ps. At 2,048 cells it missed by
20.4 ps (592,815 cells), from the sweep's discard RAM read through the note
update to its write data, and that path now ends in a register. At 4,096
cells the first run missed by 1,455.0 ps (700,704 cells), because nets that
met at 2,048 cells drove twice the loads: the tail RAM's data into 4,096 link
flags and the release engine's compares, the link read address into 32 macros
of the node RAM, and the queue's write addresses into 64 macros. The fixes,
each in the RTL and listed in the egress design note, took it to -344.8,
-1,450.4, -419.9, -175.5, -171.3 and -126.0 ps in turn, the last in the
release engine's link read loop.

A later run gave -24.7 ps (712,275 cells), with the loaded heads' link flag
lookup into the loaded flow queue first and the link read loop at -11.1 ps.
The egress and resequencer sources were the same as in the run of -126.0 ps,
and the cause of the difference has not been found.
The node RAM then got a second copy of 32 macros, so that the read of the
next head's link waits for no compare, and the area grew from 577,724.6 to
586,622.6 (-11.4 ps, the next head's link flag into the active flow). The link flags of loaded and held next heads were then looked
up a cycle late and the header store's write data got flops of their own
(-19.1 ps, the walker's deficit sum after its class choice). The walker then
added each class's quantum ahead of the choice (-109.7 ps, its charge of a
response's chunks as a ripple subtract), and the charge became a prefix
subtract, which met the clock by 25.6 ps. Runs of the final design with four
and with eight threads (``NPROC=4`` and the default) gave the same figures
to the picosecond. The margin is still smaller than the difference above,
and the layout estimate meets by 7 ps only. The resequencer alone met by
70.1 ps at 2,048 cells (97,503 cells), and with the same fixes at 4,096 cells
it meets by 76.7 ps, its layout estimate by 6 ps.

The VOQ buffer manager at 1,024 cells keeps its next-cell lanes in flops
and the other list tables in macros, and its layout estimate meets the
clock by 5 ps. Its loop through the next-cell table, two cycles over two
sub-lists, has 196.6 ps. At 32,768 cells every table is in macros and the
estimate meets by 8 ps. The first run missed by 775.5 ps on the link slots'
write address, which drove all 64 macros of a next-cell lane. Each large
table is now banked by 2,048 cells with its pins driven from registers of
the bank, and the next run missed by 756.1 ps from the frame input through
the cell buffer's bank reads. The data slot flag then came from a register
of the manager, which left -509.3 ps in the same bank arbitration, where a
bank of 4,096 rows decodes sixteen macros.

The cell buffer now parks each write in a stage of its bank and drives
every bank pin from flops (see Fixes). Measured with::

   make synth NPROC=3 SYNTH_BUILDS=rtl/fi.f:ats_fi_voq_bm SYNTH_PARAMETERS="NUM_FI=64 NUM_PLANES=8 VOQ_CELLS=32768"

the manager misses by 186.1 ps, and no endpoint of the cell buffer has
less than 200 ps of slack. The paths under 0 ps lie inside the free pool
(-186.1 ps, a lane's address register into its macros' address pins, 704
endpoints) and the queue unit (-131.6 ps), and the layout estimate meets
by 6 ps. The run took
215 s with a peak memory of 4,339 MB. The ports of this build have
444 ps of input and output delay, so the packer's part of its write paths
is only approximated here.

At 1,024 cells the same command with ``VOQ_CELLS=1024`` misses by 25.3 ps
(peak memory 1,781 MB), inside the queue unit, from ``s1_turn`` through the
splice's sub-list choice to ``last_tails_q``, on nets of fan-out 30 and 34
driven by single-strength cells. The cell buffer has no endpoint under
200 ps there either. The same command on the RTL before the bank stages met
by 113.3 ps (439,324 cells, 85,944 registers, 428,657.9 um2, layout estimate
5 ps, peak memory 1,554 MB), with 196.6 ps inside the queue unit, whose RTL
the change does not touch. The stages add about 19,000 flops. Why the
queue unit's path lost 222 ps has not been found, and the path is open.


The flat 32-link figure was taken with the multicast datapath and the staged read
choice, before the class statistics' drain choice was registered, when the
class statistics missed by 171.1 ps. Its layout estimate meets the clock by
6 ps. Since then the write groups are chosen ahead at 32 and 64 links, which
takes the candidate search, the group decode and the free count off the
write start, and the read choice has claims. The PE top with these changes
has not been synthesized flat at 32 links, so the flat 32-link row above is
not a figure of the present RTL. A flat run at 32 links was stopped after
47 minutes at 7.0 GB, and a flat run at 64 links after 883 s at 5.0 GB,
when the machine ran short of memory. The rows with units kept, at 16, 32
and 64 links, are described below.

Inner paths of the flat chips
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Plain ``make synth`` of both tops, flat at full size, missed on several
short paths inside smaller units, besides the large groups of the buffers.
The table gives those paths and the worst slack that the flat run reported
for them.

.. list-table:: Inner paths of the flat chips at full size
   :header-rows: 1

   * - Chip and unit
     - Path
     - Flat slack
   * - FI, credit scheduler
     - The grant state RAM's read flag through the hold select to stage 3's
       deficit less the request
     - -80.0
   * - FI, egress
     - A descriptor RAM's read flag through the hold select and the bank
       select to a walk's deficit
     - -76.8
   * - FI, egress
     - A repacker's read slot through the take to its own slot step and
       drained flags
     - -70.0
   * - FI, egress
     - The resequencer's active flow through the take to the loaded flow
       queue, and a loaded head's link lookup to a node RAM read enable
     - -14.1
   * - PE, multicast allowance
     - A link's received count through the outstanding subtract and the
       charge to its orphan count
     - -61.8
   * - PE, CSR
     - A link counter's flush amount through the carry over the low half
       to its write word
     - -33.7
   * - PE, entry switch
     - An output's root arbiter through the winner's request read and the
       pop to an input's head request
     - -13.7

Each unit was then synthesized alone with ``make synth NPROC=2`` and the
parameters of its place in the chip, before and after the fixes below. The
flat figures move by up to about 100 ps from run to run, and the unit
figures move as much when unrelated logic of the unit changes, so a fix
aims at a margin well above the miss.

.. list-table:: The units alone before and after (slack and layout estimate in ps)
   :header-rows: 1

   * - Unit and parameters
     - Before, worst slack
     - Before, estimate
     - After, worst slack
     - After, estimate
     - The listed path after
   * - ``ats_fi_credit_sched``, ``NUM_FI=64 NUM_PLANES=8``
     - 37.4
     - met by 2
     - 61.6
     - met by 11
     - over 200 (191.9 before)
   * - ``ats_fi_egress``, ``NUM_FI=64 NUM_PLANES=8 EGRESS_CELLS=4096``
     - 25.6
     - met by 7
     - 21.4
     - met by 2
     - descriptor to deficit over 200 (145.4 before), repacker slot step
       over 200 (105.2 before), sweep RAM reads over 200 (25.6 and 114.1
       before)
   * - ``ats_pe_mcast_allow``, ``NUM_LINKS=64 PE_CELLS=4096``
     - 58.0
     - met by 2
     - 61.6
     - met by 6
     - over 200 (58.0 before)
   * - ``ats_csr``, ``IS_PE=1 NUM_FI=64 NUM_LINKS=64 PE_CELLS=4096``
     - 69.8
     - met by 76
     - 180.4
     - met by 32
     - over 200 (121.0 before)
   * - ``ats_pe_entry_switch``, ``NUM_LINKS=64``
     - -121.6
     - met by 4
     - 81.5
     - met by 50
     - 81.5 (-62.9 before)
   * - ``ats_csr``, ``IS_PE=0 NUM_FI=64 NUM_PLANES=8 NUM_LINKS=8
       VOQ_CELLS=32768``
     - 5.1
     - met by 1
     - 75.0
     - met by 87
     - a VOQ counter bank's forward flag through its sum, 75.0 (5.1 before)
   * - ``ats_csr``, ``IS_PE=0 NUM_FI=64 NUM_PLANES=8 NUM_LINKS=8
       VOQ_CELLS=1024``
     - not run
     - not run
     - 26.7
     - met by 97
     - the same, 26.7
   * - ``ats_csr``, ``IS_PE=1 NUM_FI=16 NUM_LINKS=16 PE_CELLS=1024``
     - not run
     - not run
     - 264.6
     - met by 241
     - over 200
   * - ``ats_pe_mcast_allow``, ``NUM_LINKS=16 PE_CELLS=1024``
     - not run
     - not run
     - 108.9
     - met by 50
     - over 200
   * - ``ats_pe_entry_switch``, ``NUM_LINKS=16``
     - not run
     - not run
     - 250.2
     - met by 46
     - over 200

"Over 200" means that the path is not among the endpoints with less than
200 ps of slack, which the report lists. The egress's worst path after the
fixes, from the resequencer's load request through the wake arbiter's
advance to a leaf mask (21.4 ps), and its next, a loaded head's link lookup
into a node RAM's row select (31.3 ps), were not changed. The first had
115.6 ps before and -159.2 ps in a run between the fixes, on the same
resequencer source, and the active flow into the loaded flow queue, also
unchanged, went from 147.9 to 118.9 ps. The entry switch alone missed
before on its ports, whose 444 ps of input delay leave little time for the
route lookup.

The fixes, also listed in the table of paths fixed in the RTL below, are
these:

* The one-read one-write RAM wrapper has an option, ``HOLD_READ``, that
  drops the register which holds the last word across idle cycles. The
  macro output then reaches the user through a one-hot row select from
  flops, with no select by the read flag. The grant state RAM of the credit
  scheduler, the descriptor RAMs of the egress queue and the discard and
  block RAMs of the resequencer sweep set it to zero, because each takes
  its word only in the cycle after the read or from a bypass. The egress
  queue selects the descriptor bank by a one-hot register too.
* The egress walk charges a response's chunks to its deficit a cycle after
  the response, from the descriptor it registers anyway. The walk asks for
  nothing in that cycle, so no class choice sees the deficit before its
  charge.
* The repacker finds that a take ends the visit from the chunks left in
  the visit, their arrival and the room, in parallel with the take.
* The multicast allowance keeps each link's outstanding count in a
  register, equal to its grants less what it received, so the charge
  compare starts from flops. The link counts are added in prefix adders, and
  the grant only selects between the sums with and without it.
* The CSR counters add a flush or a read only to the bits of the
  pre-counts and one more. The middle part of the low half and the upper
  half are incremented a stage early, and the carry selects them.
  The FI's VOQ counter banks, which the split took from 5.1 to -34.9 ps on
  an unchanged path, add an event only to the amount's bits, and the carry
  flips the upper bits through flags, found in a prefix network beside each
  forwarded source, that every bit below is set.
* The entry switch registers each received entry with its route, decodes
  the output of both head sources ahead of the pop, and keeps the request
  flags zero while an input is empty. Its tree arbiters grant only while
  the chosen request stands (the arbiter's ``CHECK_HELD`` option), which
  replaces a read of the requests by the winner's index. The drop flags are
  registered, so a drop is counted a cycle later.
* The entry switch checks the route of every FI once beside the lookups,
  and an entry that finds its input queue empty requests its output from
  the input register, so the input register adds no cycle to an entry's
  way through the PE. The unit now meets the clock by 51.4 ps at 64 links
  (layout estimate by 32 ps, 59,276.9 um2 and 63,488 registers) and by
  554.6 ps at 16 links (estimate by 390 ps). With the pop of the last
  entry in that request's condition, as at 16 links, it missed by 1.1 ps
  at 64 links, and a bypass of the output queue met the layout estimate by
  3 ps only.

Credit loop in the FI
~~~~~~~~~~~~~~~~~~~~~

At the throughput target every cycle of the credit loop costs throughput, so
the FI's entry hub and credit scheduler were shortened by five cycles from a
REQUEST to its GRANT, two from a GRANT to the VOQ scheduler, one from a
REQUEST to the link and one from a credit end to the pool room (the credit
scheduler design note gives the latencies). These parts of the loop took
the same cycles before the timing fixes above as after them. Each unit was synthesized with
``make synth NPROC=1`` and the parameters of its place in the chip, before
and after.

.. list-table:: The credit loop units before and after (slack and layout estimate in ps)
   :header-rows: 1

   * - Unit and parameters
     - Before, worst slack
     - Before, estimate
     - After, worst slack
     - After, estimate
   * - ``ats_fi_entry_rx``, ``NUM_FI=64 NUM_PLANES=8``
     - 323.8
     - met by 432
     - 187.2
     - met by 239
   * - ``ats_fi_entry_tx``, ``NUM_FI=64 NUM_PLANES=8``
     - 390.9
     - met by 323
     - 116.3
     - met by 113
   * - ``ats_fi_credit_sched``, ``NUM_FI=64``
     - 61.6
     - met by 11
     - 35.3
     - met by 20

* The receive hub offers an entry whose plane FIFO is empty to its merge in
  its arrival cycle, and applies the session filter to every FIFO head beside
  the merge, so the merge register feeds the schedulers. The FIFOs write their
  free word in every cycle and the merge takes the heads by its one-hot
  grant. With the indexed choice and the plain FIFO write the unit missed by
  17.0 ps from ``node_id`` through the merge to the FIFO words.
* The transmit hub offers a scheduler's entry whose input FIFO is empty to
  the route stage in its arrival cycle.
* The credit scheduler holds a changed flow in a register while the changed
  set's FIFO is empty, and releases a credit end to the pool with the write
  of its count, from a flag registered for it. With the release taken as the
  AND of the stage flags the unit missed by 165.2 ps on the decision's path
  to the pool room, a path that these changes do not lengthen.

Hierarchical synthesis
----------------------

The PE top is synthesized with its units kept whole. Each unit is then
built once for all its places, with the ports of its text, and the top is
timed as one netlist with the units' borders in it. ``PE_SYNTH_UNITS`` in
the ``Makefile`` names the units, and you pass it as ``SYNTH_KEEP``::

   make synth NPROC=4 SYNTH_BUILDS=rtl/pe.f:ats_pe_top SYNTH_PARAMETERS="NUM_LINKS=64 PE_CELLS=4096" SYNTH_KEEP='$(PE_SYNTH_UNITS)'

Run one such synthesis at a time. Nothing is optimized across a kept
border, and a net that fans out from one unit into many kept instances is
timed unbuffered at its full fan-out, so the worst slack of a run with kept
units can be well below that of a flat run, while the layout estimate,
which buffers such nets, can still meet the clock (it does at 16 links). The row groups are one module
because their group number is a port, not a parameter. The figures by unit
below are taken from the cell report of the same run (``cells.txt``), with
each repeated unit counted at all its places. The units were not
synthesized alone in these runs, except the allocator (see the results
above). The ``ats_pe_top`` row holds the logic outside the kept units: the
core, ingress and buffer glue, the read network and the reset and frame
logic.

.. list-table:: Runs of the PE top with its units kept
   :header-rows: 1

   * - Parameters
     - Time
     - Peak memory
     - Cells
     - Registers
     - Area
     - Worst slack
     - Layout estimate
   * - ``NUM_LINKS=16 PE_CELLS=1024``
     - 123 s
     - 1,227 MB
     - 1,431,562
     - 331,209
     - 436,731.2
     - -27.5
     - meets by 35 ps
   * - ``NUM_LINKS=64 PE_CELLS=4096``
     - 2,562 s
     - not recorded
     - 7,211,037
     - 1,328,731
     - 1,973,156.6
     - -878.6
     - misses by 107 ps; paths across kept borders not estimated
   * - ``NUM_LINKS=32 PE_CELLS=2048``
     - 616 s
     - not recorded
     - 3,106,132
     - 659,935
     - 902,088.9
     - -127.1
     - meets by 30 ps

The 32 and 64-link rows are runs with ``NPROC=4`` of the RTL before a PE
buffer output could request a read while another was in flight, on a
machine with a load average of 20 to 27. The 16-link row is a run of the
present RTL with ``NPROC=2`` at a load average of about 30. A run with
``NPROC=4`` at a load average of 12 to 14 gave the same cells, area and
slacks in 55 s, with a peak of 1,392 MB. The times are those that ``make
synth`` reported.

The runs before the present RTL missed by 537.2 ps at 16 links and by
1,085.8 ps at 64 links, on the next-pointer write. The select between a
queue's unicast link and a segment's multicast link, made from the write
unit's lane input, drove every row group unbuffered (fan-out 112 at 16
links and 64 at 64), where each group decodes its own group number and row.
That write is now registered in the buffer and forwarded in the group (see
Paths fixed in the RTL). At 16 links the next runs then found, in turn, the
release of a bad cell's row into every group (-271.1 ps), the frame
counter's fan-out into every link (-268.8 ps), the allocator's free counts
(-144.3 ps) and the multicast allowance's settle amount and pool
(-139.6 ps), each fixed in the RTL as listed there.

At 16 links the present RTL misses by 27.5 ps, inside the CSR block, in a
link counter's flush add into its write word. Every link meets, the worst
by 5.9 ps. No path across a kept border misses. The worst of those is the
registered next-pointer write through a row group's forward into a buffer
output's request pointer, with 32.6 ps to spare, which a pick of a queue
being dequeued takes. The write unit's lane input into the queue counts
follows with 38.5 ps. The loop from an output's unicast ready through the
output scheduler's pick into the output's pick register and pick counts has
more than 200 ps to spare, because no path in the report (every endpoint
under 200 ps) passes through the scheduler. The CSR block and the link were
not changed by the last runs, and their inner paths move by about 100 ps
from run to run (the CSR path from -92.5 to -0.9 ps and the link path from
-28.3 to 72.8 ps in recent runs), so each needs a margin of its own before
the top can meet reliably.

At 64 links the present RTL misses by 878.6 ps. Every failing pair crosses
a kept border, and each is a net of high fan-out timed unbuffered:

.. list-table:: Failing pairs of units at 64 links, present RTL
   :header-rows: 1

   * - From
     - To
     - Endpoints
     - Worst slack
     - Path
   * - Route table
     - Entry switch
     - 19,824
     - -878.6
     - A route table entry register into every input's entry decode
   * - Buffer glue
     - Queue unit
     - 12,288
     - -714.2
     - The registered next-pointer write (fan-out 128) through a group's
       forward, its read pointer (fan-out 64) and the dequeue's group
       select to a queue head
   * - Buffer glue
     - Outputs
     - 12
     - -663.9
     - The same forward to an output's segment cursor
   * - Route table
     - Inputs
     - 3,891
     - -448.8
     - A route table entry into every input
   * - Write unit
     - Replication
     - 133
     - -433.3
     - A lane's committed descriptor into a lookup queue's count
   * - Write unit
     - Queue unit
     - 104
     - -404.5
     - A lane's input through the queue choice to a queue count
   * - Buffer glue
     - Replication
     - 6
     - -319.5
     - The forward to the walk's next pointer
   * - Route table
     - CSR block
     - 16
     - -301.4
     - A route table entry into the CSR's input statistics

At 32 links the present RTL misses by 127.1 ps, from a lane's input in
the write unit through the queue unit's queue choice to a queue count
(1,974 endpoints). The route table's entries miss by 65.1 ps into the
entry switch and by 31.1 ps into the inputs, and inside their units the
read arbiter misses by 18.5 ps, the CSR block by 17.9 ps (the counter
flush add) and the entry switch by 10.6 ps.

The forward that the registered next-pointer write needs is now on the
dequeue path at 64 links. It could be taken off by comparing the write
with the row that each group starts next, a cycle ahead, and registering
the match per group. None of these paths has been pipelined yet.

.. list-table:: Cells, registers and area by unit at 16 links
   :header-rows: 1

   * - Unit
     - Places
     - Cells
     - Registers
     - Area
   * - ``ats_pe_buffer_group``
     - 16
     - 225,696
     - 51,712
     - 226,489.8
   * - ``ats_link``
     - 16
     - 291,952
     - 62,032
     - 44,725.6
   * - ``ats_pe_input``
     - 16
     - 256,209
     - 71,888
     - 38,098.2
   * - ``ats_pe_buffer_output``
     - 16
     - 240,320
     - 66,960
     - 35,478.4
   * - ``ats_pe_buffer_mcast_queues``
     - 1
     - 108,819
     - 29,312
     - 18,467.3
   * - ``ats_csr``
     - 1
     - 66,065
     - 13,356
     - 14,565.0
   * - ``ats_pe_group_table``
     - 1
     - 625
     - 149
     - 13,510.6
   * - ``ats_pe_buffer_replicate``
     - 1
     - 6,021
     - 877
     - 10,176.9
   * - ``ats_pe_entry_switch``
     - 1
     - 54,180
     - 11,728
     - 7,891.0
   * - ``ats_pe_buffer_queues``
     - 1
     - 43,534
     - 7,936
     - 6,776.1
   * - ``ats_pe_top``
     - 1
     - 38,722
     - 880
     - 5,770.7
   * - ``ats_pe_buffer_alloc``
     - 1
     - 28,959
     - 6,498
     - 4,928.5
   * - ``ats_pe_class_stat``
     - 1
     - 22,439
     - 3,398
     - 3,304.0
   * - ``ats_pe_buffer_write``
     - 1
     - 21,203
     - 1,103
     - 2,932.0
   * - ``ats_pe_mcast_allow``
     - 1
     - 10,763
     - 1,484
     - 1,574.8
   * - ``ats_pe_out_sched``
     - 1
     - 5,396
     - 688
     - 704.6
   * - ``ats_pe_buffer_read_arb``
     - 1
     - 2,942
     - 97
     - 305.4
   * - ``ats_pe_route_table``
     - 1
     - 862
     - 120
     - 106.1

.. list-table:: Cells, registers and area by unit at 64 links
   :header-rows: 1

   * - Unit
     - Places
     - Cells
     - Registers
     - Area
   * - ``ats_pe_buffer_group``
     - 64
     - 1,531,968
     - 216,064
     - 992,662.0
   * - ``ats_link``
     - 64
     - 1,170,432
     - 248,128
     - 179,068.5
   * - ``ats_pe_input``
     - 64
     - 1,037,146
     - 287,936
     - 154,825.1
   * - ``ats_pe_buffer_output``
     - 64
     - 966,528
     - 268,224
     - 142,780.4
   * - ``ats_pe_buffer_replicate``
     - 1
     - 37,872
     - 2,925
     - 121,537.2
   * - ``ats_pe_top``
     - 1
     - 572,292
     - 3,430
     - 79,588.5
   * - ``ats_pe_buffer_mcast_queues``
     - 1
     - 438,735
     - 118,272
     - 74,581.2
   * - ``ats_pe_buffer_queues``
     - 1
     - 474,271
     - 37,888
     - 63,574.5
   * - ``ats_pe_entry_switch``
     - 1
     - 368,258
     - 55,168
     - 53,021.6
   * - ``ats_csr``
     - 1
     - 197,422
     - 35,376
     - 37,300.1
   * - ``ats_pe_buffer_alloc``
     - 1
     - 135,747
     - 27,387
     - 21,628.9
   * - ``ats_pe_class_stat``
     - 1
     - 106,880
     - 13,562
     - 15,263.1
   * - ``ats_pe_group_table``
     - 1
     - 625
     - 149
     - 13,510.6
   * - ``ats_pe_buffer_write``
     - 1
     - 87,275
     - 4,753
     - 12,222.0
   * - ``ats_pe_mcast_allow``
     - 1
     - 40,791
     - 5,668
     - 6,059.2
   * - ``ats_pe_out_sched``
     - 1
     - 21,320
     - 2,752
     - 2,808.4
   * - ``ats_pe_buffer_read_arb``
     - 1
     - 21,548
     - 593
     - 2,417.8
   * - ``ats_pe_route_table``
     - 1
     - 1,927
     - 456
     - 307.2

Whole FI chip
~~~~~~~~~~~~~

You synthesize the whole FI with ``make synth-fi``. It keeps every unit of
``ats_fi_top`` whole (``FI_SYNTH_UNITS`` in the ``Makefile``), so each is
built once at its chip parameters and the top is timed across their ports,
and it takes the buffer size from ``FI_VOQ_CELLS`` (1,024 by default)::

   make synth-fi
   make synth-fi FI_VOQ_CELLS=32768

With units kept, the run also files every endpoint under 200 ps of slack by
the units that hold the start and the end of its worst path. You find the
worst slack and the endpoint count of each pair in
``build/synth/ats_fi_top/units.txt`` and the worst path of each pair in
``unit_paths.txt`` beside it. The name ``top`` stands for the chip's ports
and the top's own registers. An endpoint is filed by its worst path only, so
a path between units into an endpoint with a worse path inside its unit is
not seen there. The first three rows and the row at 32,768 cells were
measured before the egress, resequencer and credit scheduler changes made
at the same time were merged, and the fourth row after them. Each of those
five runs took 1,400 to 1,620 s with four threads. The first run went
through ``make synth`` with the same units kept and the same parameters,
before the target existed. The last row is the present RTL (main at commit
``f819968``), after the session unit took the UP flag of its session and
answered every session entry from it, which also gave the entry receiver
one more output. That run took 230 s with four threads (``NPROC=4``), on a
machine with a load average of 8 to 29.

.. list-table:: ``make synth-fi`` (area in um2, slack in ps)
   :header-rows: 1

   * - RTL
     - ``FI_VOQ_CELLS``
     - Cells
     - Registers
     - Area
     - Worst slack
     - Total negative slack
     - Layout estimate
     - Peak memory
   * - No boundary registers
     - 1,024
     - 1,849,015
     - 382,725
     - 1,168,298.4
     - -263.8
     - -35,713.9
     - met by 2
     - 2.9 GB
   * - Link state registered
     - 1,024
     - 1,849,468
     - 382,741
     - 1,168,320.5
     - -114.5
     - -7,470.5
     - met by 2
     - 3.0 GB
   * - Dequeue request registered too
     - 1,024
     - 1,849,584
     - 382,752
     - 1,168,335.3
     - -169.7
     - -1,633.4
     - missed by 32
     - 2.8 GB
   * - Dequeue request registered too, later units
     - 1,024
     - 1,859,818
     - 383,023
     - 1,177,817.0
     - -240.4
     - -48,053.1
     - met by 9
     - 2.8 GB
   * - Dequeue request registered too
     - 32,768
     - 1,939,147
     - 369,282
     - 6,878,138.5
     - -858.5
     - -113,632,910.7
     - met by 14
     - 4.4 GB
   * - Link state registered, present RTL
     - 1,024
     - 1,863,374
     - 383,070
     - 1,178,058.9
     - -212.7
     - -64,344.5
     - met by 29
     - 2.9 GB

The first run missed by 263.8 ps inside the links, from the link state
register to the receive control's queue. The state register drove the
link's ``state`` port, which fed the CSR, the spray, the entry transmitter,
the session, the egress and the credit scheduler: 126 loads on one net,
with 397 ps in its driver. The top now registers the link states at the
links' border, and the other units see a change a cycle later. The links'
own worst path then met by 107.4 ps, and the worst path between units ran
from the VOQ scheduler's pick through the dequeue request into the buffer
manager's d0 decode (-81.0 ps). A register on the dequeue request, with
the buffer manager answering a cycle later, met that path (the paths from
the top's registers into the buffer manager by 91.4 ps). With both
registers in place, ``fabric_plane_flap`` fails at seed 1 on a packet that
the failure of plane 2 lost outside the scoreboard's loss window, and
``fabric_mcast_session_fi_reset`` at seed 1 on three packets that FI 1's
egress received whole and never delivered (both traced in the known
issues). No fault was found in the scheduler, the buffer manager or the
spray, and the scheduler now takes a registered request (see VOQ
scheduler in the unit interfaces chapter). The present RTL still holds the
link state register only, as in the second run, until those tests pass
with the dequeue register, so the dequeue path is open (-94.0 ps in the
run of the present RTL).

The fourth run holds both registers on the units after the egress,
resequencer and credit scheduler changes, before the session unit's last
change. It took 1,525 s with four threads. The dequeue path meets there
(the top's registers into the buffer manager by 71.4 ps), and the worst
path between units runs from the packer's write placement through the
column steering to a cell buffer macro's chip enable (-37.2 ps, 4,520
endpoints). Inside units the credit
scheduler misses by 240.4 ps (stage 3 class to the changed set's count),
the egress by 132.1 ps and the CSR by 91.6 ps.

The run of the present RTL misses by 212.7 ps inside the credit
scheduler, and its layout estimate meets by 29 ps. Its paths under 0 ps are
these. Every other pair of units has more than 0 ps. No path with less than
200 ps of slack starts in, ends in or passes through the session unit or
the entry receiver (all 5,718 endpoints of the report were searched), so
neither the session unit's UP flag and answer logic nor the entry
receiver's new output is on a failing path.

.. list-table:: Paths under 0 ps in ``make synth-fi`` at 1,024 cells, present RTL
   :header-rows: 1

   * - From
     - To
     - Endpoints under 200 ps
     - Worst slack
     - Worst path
   * - Credit scheduler
     - Credit scheduler
     - 773
     - -212.7
     - The stage 3 class register to a flow's live flag in the report, on
       nets of fan-out up to 129
   * - Egress
     - Egress
     - 494
     - -149.2
     - The resequencer sweep's checked flow through the sequence compares
       to its cleaned discard entry
   * - VOQ scheduler
     - Buffer manager
     - 3
     - -94.0
     - The pick's member register through the dequeue request to the queue
       unit's d1 turn flag
   * - Packer
     - Packer
     - 76
     - -76.7
     - A lane's stage B close flag through the idle time's subtract and
       compare to its expiry register
   * - CSR
     - CSR
     - 522
     - -46.7
     - A VOQ statistics bank's forward flag through its sum to the sum
       register
   * - VOQ scheduler
     - Spray
     - 63
     - -30.1
     - The pick's class register (fan-out 49) through the multicast
       allocation to a plane's reported count
   * - Top
     - Spray
     - 824
     - -25.8
     - A link state register (fan-out 70) through the spray and the VOQ
       scheduler back into a plane's reported count

The worst path from one unit to another that meets is from the packer to
the buffer manager (65.7 ps). In the third run the paths under 0 ps were
inside the CSR (-169.7 ps, a VOQ statistics bank's valid flag through its
sum), from ``host_fi_tkeep`` through the packer's keep check, then built as
a carry chain (-39.5 ps), inside the credit scheduler (-26.9 ps, stage 3
class to the grant's class output) and inside the egress (-1.4 ps, a node
RAM bank's read flag through the row choice).

The figures inside a unit move from run to run, because each kept unit is
built against estimated times at its borders, and these change when the
logic around it changes. Between the second and third runs, whose RTL
differed only in the dequeue register of the top, the CSR went from -57.8
to -169.7 ps, the spray from -108.2 to 52.5 ps and the egress from -114.5 to
-1.4 ps. Alone, each of these units was last measured with a positive slack
(table above), except the egress.

The contiguous keep check of the packer is now written as a compare of the
keep with itself shifted by one bit, with no carry chain. That change was
made after the third run at 1,024 cells, and in the fourth and in the run
of the present RTL no path from the chip's ports into the packer had less
than 200 ps of slack.

At 32,768 cells the run took 1,620 s. The worst path lies inside the buffer
manager, from a column's write queue head through the bank choice to a
cell buffer bank's row register (-858.5 ps, against -509.3 ps for the
manager alone), and the next from the packer's write stage through the
column steering into the write data pins of a cell buffer macro
(-514.8 ps). The 50,000 worst endpoints that the report holds all lie in
the buffer manager or on this path into it, so no other pair of units was
reached at this size. The run was started 21 s before the packer's keep
check change was saved, so it may hold either form of that check.

Whole FI chip, flat
~~~~~~~~~~~~~~~~~~~

Plain ``make synth`` builds ``ats_fi_top`` flat at its full size
(``NUM_FI=64``, ``NUM_PLANES=8``, ``VOQ_CELLS=32768``). You run it alone,
because it needs more than 8 GB::

   make synth NPROC=3 SYNTH_BUILDS=rtl/fi.f:ats_fi_top

The run of the RTL before the bank stages missed by 688.2 ps. Its three
worst groups of endpoints all ended in the pins of the cell buffer's
macros: from the packer's column write (-688.2 ps, 38,128 endpoints), from
the frame timer through the data slot flag (-667.4 ps, 94,959 endpoints)
and from a plane's pair select (-618.7 ps, 143,937 endpoints). Two runs
followed with the bank stages.

.. list-table:: ``make synth`` of the flat FI at 32,768 cells (area in um2, slack in ps)
   :header-rows: 1

   * - RTL
     - Cells
     - Registers
     - Area
     - Worst slack
     - Layout estimate
     - Peak memory
     - Time
   * - Bank stages, every pair's read formed with the starts
     - 1,973,559
     - 385,095
     - 6,891,981.5
     - -197.8
     - met by 77
     - 8,229 MB
     - 871 s
   * - Bank stages, present RTL
     - 1,973,669
     - 385,095
     - 6,891,573.7
     - -424.5
     - met by 21
     - 8,172 MB
     - 1,158 s

In the first run the only paths into the cell buffer under 0 ps came from
the spray's read start through the next read of column pairs 1 to 7
(-50.9 ps, 76 endpoints). The present RTL forms those reads without the
starts. In the second run the cell buffer's worst endpoint is a column 0
queue register of a packer lane's header write (-37.5 ps, 2 endpoints under
0 ps and 60 under 200 ps). That path spends 2,150 ps inside the packer,
from the close queue's head pointer through the header's CRC close, and
80 ps in the column. In the first run, on the same column RTL, no endpoint
of the cell buffer's write queues had less than 200 ps, so the path is
near the clock and open. No other path into the cell buffer is under 0 ps.

The other paths under 0 ps of the second run lie outside the cell buffer,
in units whose RTL is the same in both runs. The worst run from the VOQ
scheduler's select into the spray's multicast unit (-424.5 ps, where the
first run's worst path into that unit missed by 158.2 ps) and into the
queue unit (-252.7 ps), and lie inside the free pool (-201.9 ps), the CSR's
statistics (-172.4 ps), the VOQ scheduler, the egress, the resequencer,
the queue unit and the credit scheduler (-91.5 to -14.9 ps).

Fixes
-----

Every fix keeps the function at the unit's ports and its latency, except
the two boundary registers of the FI top, which add a cycle between units,
and the entry switch's drop registers, which add a cycle to its drop count. The unit
tests of each unit were run after its fixes and all pass.

.. list-table:: Paths fixed in the RTL
   :header-rows: 1

   * - Unit and file
     - Failing path
     - Fix
   * - PE, ``ats_pe_buffer.sv`` and ``ats_pe_buffer_group.sv``
     - In the PE top with units kept, a write lane's input through the
       next-pointer write select, unbuffered to every row group, to a
       group's next pointer register (-537.2 ps at 16 links, -1,085.8 ps
       at 64)
     - The next-pointer writes are registered in the buffer before they
       fan out to the groups, so a write lands a cycle after the link. A
       group forwards a write of its landing cycle to a read or walk of the
       same row, so the dequeue still sees the new pointer.
   * - PE, ``ats_pe_buffer.sv``
     - In the PE top with units kept, a lane's input through its CRC
       verdict and the release of a bad cell's row, unbuffered to every
       group, to a group's read count and the allocator's free ring
       (-271.1 ps at 16 links)
     - The releases, with the walk's, are registered before they reach the
       groups and the allocator. A released row was never linked, so no
       read meets it in the extra cycle.
   * - PE, ``ats_pe_ingress.sv``
     - In the PE top with units kept, the core's frame counter through one
       inverter of fan-out 85 into every link's transmit plan (-268.8 ps
       at 16 links)
     - Every link and its input take a frame timer of their own, which
       leaves reset with the core's and counts in step with it.
   * - PE, ``ats_pe_buffer_alloc.sv``
     - At 16 links in the PE top, a candidate's group through its free
       count, the rank of the usable candidates and the lane choice to the
       free count (-188.5 ps) and to a group's start (-14.2 ps)
     - Each group has a registered flag that it holds a free row, which the
       candidates read instead of the count. The count and the flag are
       summed with and without a pop, and the pop only selects.
   * - PE, ``ats_pe_mcast_allow.sv``
     - At 16 links in the PE top, the visit pointer through the settle
       amount's subtract and compare (-133.1 ps), and the registered want
       through the room check and the decision into the pool adder
       (-139.6 ps)
     - Every link's settle amount is computed beside the others and the
       visit selects one. The pool less its losses, and that sum plus the
       want, are summed before the decision, which selects one. Both
       selects are written as AND-OR, because synthesis otherwise shares
       the subtract or adder across the multiplexer and puts it after the
       select again.
   * - PE, ``ats_pe_buffer_replicate.sv``
     - The oldest tag of a lane, through a 2,064-way read of the closed
       flags, the lane choice and the counts, to the counts (-1,686 ps), then
       the choice to the store read address and the members RAM pins
     - The closed state is a lap bit in the segment RAM. The RAM is split
       into even and odd banks whose registered addresses cover the oldest
       tag and the one after it, so no read address waits for the choice,
       and the chosen entry is taken from the banks in the next cycle. The
       counts are differences of running totals, so a pop only enables an
       incrementer.
   * - PE, ``ats_pe_buffer_alloc.sv`` and ``ats_pe_buffer.sv``
     - At 64 links, the search pointer through the rotation, the prefix
       count over 64 groups and the choice to a candidate register
       (-102.5 ps), and at 32 links in the PE top the write candidate through
       the lane's group decode to a free count (-198.5 ps)
     - The open flags of every group are registered a cycle before the
       search, in the order of its pointer, and the search's own choices are
       taken off them by a mask that is one pointer step apart. The prefix
       count is a thermometer code, one AND-OR per level. The groups held for
       the next write cycle are decoded and their rows read a cycle ahead,
       and the writes reach the row groups decoded by group, so the write
       cycle only ranks the requests.
   * - Link, ``ats_link_tx.sv``
     - ``frame`` to the planned control entries (``plan_entry_p1``), then
       to the addressed entry queue (``queue_q``)
     - The control entries are filled for both takes of a control beat and
       the frame decode only selects one. The entry queue is a ring with a
       head pointer instead of a shift register, so a take moves the head
       and no longer steers the entries.
   * - PE, ``ats_pe_entry_switch.sv``
     - Input queue read pointer, through the queue read, the output link
       compare, the round-robin arbiter and the winner's data, to the output
       queue
     - The head of every input queue sits in its own register with its
       output link decoded one-hot, so the arbiters start from flops. The
       rest of the queue is a FIFO of three behind it, so the input still
       holds four entries. The winner's entry is selected by the one-hot
       grant rather than by its index.
   * - Credit scheduler, ``ats_fi_credit_sched_entry.sv``
     - Stage 1 flow, through the compare with the last write, the count
       compares and the new counts, to the taken count RAMs
     - The match with the write in flight is made when the entry is
       registered. The counts are compared against the RAM data and the last
       write in parallel, in a compare tree, and the match picks the result.
   * - Credit scheduler, ``ats_fi_credit_sched.sv`` and
       ``ats_fi_credit_sched_grant.sv``
     - Stage 1 flow, through the eligible lookup, to the weight flop RAM
     - The weight read address is registered in the top, with a table
       command ahead of a pick. A killed check reads the weight too, and
       never uses it.
   * - Credit scheduler, ``ats_fi_credit_sched_end.sv``,
       ``ats_fi_credit_sched_grant.sv``, ``ats_fi_credit_sched_room.sv`` and
       ``ats_fi_credit_sched_select.sv``
     - Stage 3 flow, through the end write match and the fresh flag lookup,
       to the pool, total and class rooms
     - The end write that stage 3 meets and the fresh flag of the flow are
       both known a cycle early, and are matched and registered in stage 2.
       The rooms add a negated change that is chosen, not computed, after
       the decision, in a prefix adder.
   * - Credit scheduler, ``ats_fi_credit_sched_grant.sv`` and
       ``ats_fi_credit_sched_hold.sv``
     - Stage 3 class, through the class hold select and the flow compare,
       the decision and the report's changed set (100 ps short)
     - Whether a hold keeps the flow off is decided in stage 2, from the
       holds and the hold that stage 3 sets in the same cycle, and
       registered.
   * - Credit scheduler, ``ats_fi_credit_sched_report.sv``
     - Stage 3 flow, through the lookup of its queued bit and the decision,
       to the write enables and count of the changed set (2.0 ps short)
     - The queued bit of the flow that reaches the decision next is looked
       up a cycle early, as it will stand after that cycle, and registered,
       so the decision only gates the write.
   * - Credit scheduler, ``ats_fi_credit_sched_room.sv``
     - Stage 3 class, through the class count select and its sum with the
       decided amount, to the class count (2.6 ps to spare after the split)
     - The class count after a grant to either target and after a flush is
       summed alongside the decision, which selects one.
   * - FI top, ``ats_fi_top.sv``
     - A link's state register through its ``state`` port, loaded by six
       units, to the link's receive control (-263.8 ps)
     - The top registers the link states before they reach the other
       units, which see a change one cycle later. The links keep their own
       timing.
   * - Packer, ``ats_fi_packer_lane.sv``
     - ``host_fi_tkeep`` through the contiguous keep check to a lane's
       input slice (-39.5 ps in the whole chip)
     - The check compares the keep with itself shifted by one bit instead
       of adding one to it, so it has no carry chain.
   * - Buffer manager, ``ats_fi_voq_bm_column.sv``,
       ``ats_fi_voq_bm_cellbuf.sv`` and ``ats_fi_voq_bm.sv``
     - At 32,768 cells, where a bank spans sixteen macros, the packer's
       column write, the data slot flag and a plane's pair select through a
       column's bank arbitration to the enable, row and data pins of the
       bank macros (-688.2, -667.4 and -618.7 ps in the flat FI)
     - Every write enters its port's column queue, and the winning head
       parks in a stage of one write per bank, so the arbitration starts
       from flops. Each bank's enable, write enable and row are registered
       a cycle ahead from the next plane state, the stage and a data slot
       flag of the next cycle, and its data comes from the stage. A read
       takes a parked or queued write of its cell, and a free voids a
       parked write as it voids a queued one. The banks are read in the
       same cycles as before, so the beats keep their timing. A write
       reaches its bank two cycles later than before, which the forward
       hides from the reads, and a port's column ready counts every write
       it has queued, so it can fall in other cycles than before.
   * - Credit scheduler, ``ats_fi_credit_sched_grant.sv``, and the RAM
       wrapper, ``ats_ram_1r1w_asap7.sv``
     - The grant state RAM's read flag through the hold select to stage 3's
       deficit less the request (-80.0 ps in the flat FI)
     - The RAM is read without the hold (``HOLD_READ`` zero), and its rows
       are selected one-hot from flops.
   * - Egress, ``ats_fi_egress_queue.sv`` and ``ats_fi_egress_walk.sv``
     - A descriptor RAM's read flag through the hold and bank selects to a
       walk's deficit (-76.8 ps in the flat FI)
     - The descriptor RAMs are read without the hold and their bank is
       selected one-hot. The walk charges the chunks a cycle later from its
       registered descriptor.
   * - Egress, ``ats_fi_egress_pack.sv``
     - A repacker's read slot through the take to its slot step and drained
       flags (-70.0 ps in the flat FI)
     - The end of a visit is found from the span left, beside the take.
   * - Resequencer, ``ats_fi_reseq_sweep.sv``
     - The sweep's discard RAM read flag through the note update to the
       cleaning write (25.6 ps in the egress alone)
     - The discard and block RAMs are read without the hold.
   * - PE, ``ats_pe_mcast_allow.sv``
     - A link's received count through the outstanding subtract and the
       charge to its orphan count (-61.8 ps in the flat PE)
     - The outstanding count is a register, and the counts are summed in
       prefix adders.
   * - CSR, ``ats_csr_counters.sv``
     - A link counter's flush amount through the carry over the low half
       to its write word (-33.7 ps in the flat PE)
     - The sums carry only across the pre-count bits and one more, and the
       registered increments of the parts above are selected.
   * - CSR, ``ats_csr_count_bank.sv``
     - A VOQ counter bank's forward flag through the select and the 64-bit
       sum to the sum register (-34.9 ps in the FI CSR alone after the
       counter split)
     - The event is added to the amount's bits only, and the carry flips
       the upper bits through prefix flags of each source.
   * - PE, ``ats_pe_entry_switch.sv`` and ``ats_arb_rr_tree.sv``
     - An output's root arbiter through the winner's request read and the
       pop to an input's head request (-13.7 ps in the flat PE)
     - The tree grants only while its chosen request stands, both head
       sources are decoded ahead, the request flags are zero while an input
       is empty, and the entries and their routes are registered at the
       input.
   * - VOQ scheduler, ``ats_fi_voq_sched_select.sv`` and
       ``ats_fi_voq_sched_issue.sv``
     - In the flat FI at 32,768 cells, the pick's class register, one net
       of fan-out 33 and 143 fF, through the commit and the multicast
       allocation to a plane's reported count in the spray (-342.3 ps), and
       through the dequeue request to the queue unit's d1 stale flags
       (-234.0 ps)
     - The pick is registered six times, with its multicast flag decoded
       ahead, one copy each for the commit and the multicast heads, the
       credit check, the sequence read, the dequeue request, the spray's
       allocation and the buffer manager's head and restart reads, which
       take their copy on a port of their own because their macro address
       pins were most of the request's load. The copies carry the ``keep``
       attribute, because synthesis joins equal registers.
   * - Spray, ``ats_fi_spray_mcast.sv``
     - In the flat FI at 32,768 cells, a unicast allocator pointer through
       the plane room, the scheduler's commit and the multicast start to a
       plane's started and reported counts (-179.9 ps, 91 endpoints in
       ``make synth``)
     - The started, queued and reported counts are formed for a start and
       for no start from registers and the allocation's cells, and the
       start only selects one. In the spray alone (``make synth`` with
       ``NUM_FI=64``) the worst slack went from 41.8 ps to 182.5 ps and
       the layout estimate from met by 10 ps to met by 60 ps.
   * - VOQ scheduler, ``ats_fi_voq_sched_engine.sv``
     - The choice register ``op0_q`` through the flag set of the engine
       (-126.0 ps in the scheduler alone at 32,768 cells), on a net of
       fan-out 30 that also drove the state and tail macros
     - The read copy of the choice, which synthesis had joined with
       ``op0_q``, carries the ``keep`` attribute.
   * - VOQ scheduler, ``ats_fi_voq_sched_entry.sv``
     - A changed set's word register through the entry choice and the
       compare of the chosen VOQ with the write of the same cycle to the
       read enable of a next-sequence macro (-48.6 ps in the flat FI)
     - Each candidate is compared with the writes before the choice, which
       then selects the compare, so the read enables do not wait for the
       chosen VOQ's net to the address pins of both tables.
   * - Buffer manager, ``ats_fi_voq_bm_queues.sv``
     - The dequeue request's valid, as the enable of the d1 registers
       behind a gate of fan-out 127 (part of the -234.0 ps path above)
     - The d1 registers load in every cycle, since only ``d1_valid_q``
       marks a dequeue there.
   * - Buffer manager, ``ats_fi_voq_bm_pool.sv`` and ``ats_fifo_ram.sv``
     - A pool FIFO's write and read address registers straight into the
       address pins of the lane's 64 macros (-195.6 ps, 896 endpoints)
     - At 32,768 cells a lane's FIFO is split into eight banks of 1,024
       cells, filled and read in turn, each with address registers of its
       own (the FIFO's ``BANKS`` option, which only the pool sets).
   * - Buffer manager, ``ats_fi_voq_bm_table.sv``
     - A segment link table's read data through the next head to another
       bank's read index, whose enable decodes the bank from that late
       address (-63.0 ps in the flat FI, -170.3 ps in the manager alone)
     - Every bank loads the read address in every cycle, and only its
       registered read flag marks a read. The copies of the banks carry
       the ``keep`` attribute.
   * - PE, ``ats_pe_buffer_alloc.sv``
     - In the flat PE at 64 links, a link's cell start through the lane
       ranks and the group decode to a free count (-302.3 ps)
     - Where groups are chosen ahead, a group's pop is registered and taken
       off its free count a cycle later. The count shown to the buffer
       subtracts the registered pop, so it is exact in every cycle.
   * - PE, ``ats_pe_buffer_group.sv`` and ``ats_pe_buffer.sv``
     - In the flat PE at 64 links, the same start to a row group's stage
       flags, row and copies (-132.4 ps)
     - The stage flags shift and the read's copies load in every cycle.
       The row and lane load while a read starts or the group is held for
       a write, and the hold selects them, because reads keep off held
       groups.
   * - PE, ``ats_pe_class_stat.sv``
     - In the flat PE at 64 links, a lane's refused cell through every
       output's compare to a pending count (-84.0 ps)
     - Each lane's events are decoded by output and by class before their
       register.
   * - PE, ``ats_pe_out_sched.sv``
     - In the flat PE at 64 links, the open segment flag through the class
       compare and the round robin to its turn registers (-160.3 ps)
     - The open segment's class is kept one-hot.

The output scheduler alone
(``make synth NPROC=2 SYNTH_BUILDS=rtl/pe.f:ats_pe_out_sched SYNTH_PARAMETERS="NUM_LINKS=64"``)
went from 183.1 ps to 272.7 ps with the one-hot class (layout estimate
from 216 ps to 241 ps), and the class statistics alone, with the same
parameters, from 387.4 ps to 422.5 ps (layout estimate from 227 ps to
367 ps). The worst paths of both start at their ports. The allocator alone at 64
links (``SYNTH_PARAMETERS="CELL_GROUPS=64 LANES=8 STAGES=4 AHEAD=1"``) went
from 22.7 ps to 79.9 ps, with no free count among its endpoints under
200 ps, but its layout estimate fell from 17 ps to 4 ps on the write
requests' path from its ports to the group lane outputs. The buffer at 32
links missed by 152.9 ps before the buffer changes above, in the route
table's path into the replication unit, and its run after them stopped
when the disk ran full, so it has no figure yet. The flat PE top has not
been synthesized again with these four changes.

``make formal`` proves the compare tree equal to the package functions
``count_ahead`` and ``seq_after``, and the prefix adder equal to the plain
sum (Formal proofs of the buffers and the credit pool, section Credit
scheduler trees). The link's design note still describes the entry queue as a shift
register and should be brought in line with the ring.

Other checks
------------

Verilator's lint with ``-Wall`` and slang are clean on both shipped builds,
with and without the macros. ``make elab`` passes on both, with no read
reported that can pass the end of an array.

Layout
------

``make pnr`` synthesizes each unit and places and routes it with the
OpenROAD flow scripts, one unit at a time, at the layout size set of
``ats_pkg``. Both chips are far over 40,000 cells at that size, so they are
laid out unit by unit, every unit with ``syn/config.mk`` and
``syn/constraints.sdc``. You choose the units with ``PNR_UNITS`` and the
threads with ``PNR_CORES``, for example::

   make pnr PNR_UNITS=link:syn/synth_link.f:ats_link: PNR_CORES=2

The units of the FI and PE tops are laid out whole, except four that are too
large for one layout (the VOQ buffer manager with 439,000 cells, the egress
with 721,000, and the PE buffer and ingress at 16 links). These are laid out
by their submodules, each with the parameters that its parent passes at the
layout size. A submodule repeated per link, output, host port or cell column
(``ats_pe_input``, ``ats_pe_buffer_group``, ``ats_pe_buffer_output``,
``ats_fi_egress_walk``, ``ats_fi_egress_pack`` and
``ats_fi_voq_bm_column``) is laid out once, and its copies differ at most in
a constant index. The link and the PE entry switch inside the PE ingress,
and the resequencer inside the egress, are entries of their own.

A unit passes when its flow ends with a GDS, the router reports no DRC
violation, every signal net has a wire, and setup and hold slack are not
negative at the WC and BC corners. ``syn/signoff.tcl`` times these with
propagated clocks and extracted parasitics. Every port must also have a
minimum and a maximum delay, and the routed netlist must be proved equal to
its RTL from reset. Inputs, ``rst_n`` included, have delays of 444 ps
maximum and 111 ps minimum, and outputs 444 ps and 0 ps. ``rst_n`` is timed
because every unit takes it from its chip's reset synchronizer. After macro
placement, each SRAM macro is moved by less than one track so that its pins
lie on the M4 tracks, and M5 is blocked over a strip of 120 nm centred on its
pin edge, so that the router enters every macro pin on M4 from outside the
macro (see Macro pin access below). Two hooks act only on the units that need
them. Before pin placement, ``syn/pin_layers.tcl`` adds M6 and M7 to the
pin layers when the ports outnumber the tracks of M4 and M5 along the die
edge. After the clock tree, ``syn/hold_repair.tcl`` repairs hold again,
without the cap of 20 percent on new buffers, when hold is still missed. The link also runs
``link_cells`` on its synthesized netlist from X in the four-state simulator,
and every control output must be known after reset. At the fast corner the
flow drops one unconditional A-to-Y arc of the XOR2 and XNOR2 cells, which
the slow library lacks. The conditional arcs still time those paths.

At the end of a run, ``make pnr`` prints a table with one line for each
unit: its cells, cell area and utilization, the worst setup slack and total
negative setup slack at each corner, the worst hold slack and its total at
each corner, the router's DRC count, the unrouted nets and the equivalence
result. The run fails if a unit's line in the results is not understood or
any of these figures is missing, as well as on any miss.

.. list-table:: Units through ``make pnr`` (slack in ps, area in um2)
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells
     - Core area
     - Utilization
     - Time
     - WC setup / hold
     - BC setup / hold
     - DRC
   * - ``ats_fi_entry_tx``
     - ``NUM_FI=64 NUM_PLANES=8``
     - 5,134
     - 1,291
     - 47.6%
     - 70 s
     - 579.2 / 50.0
     - 970.8 / 29.2
     - 0
   * - ``ats_pe_out_sched``
     - ``NUM_LINKS=16``
     - 6,436
     - 1,695
     - 44.8%
     - 156 s
     - 470.4 / 67.3
     - 917.0 / 38.5
     - 0
   * - ``ats_fi_session``
     - ``NUM_FI=64 NUM_PLANES=8``
     - 9,296
     - 2,588
     - 44.4%
     - 35 s
     - 1,312.2 / 42.6
     - 1,560.6 / 41.3
     - 0
   * - ``ats_fi_entry_rx``
     - ``NUM_FI=64 NUM_PLANES=8``
     - 19,590
     - 6,190
     - 43.4%
     - 60 s
     - 1,041.8 / 16.4
     - 1,457.3 / 33.6
     - 0
   * - ``ats_link``
     - none
     - 22,663
     - 6,831
     - 45.2%
     - 252 s
     - 940.6 / 30.7
     - 1,222.7 / 31.2
     - 0
   * - ``ats_pe_entry_switch``
     - ``NUM_LINKS=16``
     - 66,632
     - 19,652
     - 44.8%
     - 770 s
     - 348.6 / 43.0
     - 859.4 / 33.5
     - 0
   * - ``ats_csr`` (PE, 55 macros)
     - ``IS_PE=1 NUM_LINKS=16 PE_CELLS=1024``
     - 92,069
     - 38,998
     - 44.0%
     - 828 s
     - 412.7 / 60.8
     - 933.6 / 8.3
     - 0
   * - ``ats_fi_spray``
     - ``NUM_FI=64``
     - 152,635
     - 41,687
     - 47.9%
     - 912 s
     - 412.5 / 51.3
     - 900.7 / 30.8
     - 0
   * - ``ats_fi_credit_sched`` (28 macros)
     - ``NUM_FI=64``
     - 77,792
     - 39,952
     - 43.3%
     - 886 s
     - 361.4 / 27.0
     - 1,142.6 / 17.2
     - 0
   * - ``ats_csr`` (FI, 30 macros)
     - ``IS_PE=0 NUM_FI=64 NUM_PLANES=8 VOQ_CELLS=1024``
     - 92,762
     - 48,220
     - 43.0%
     - 1,074 s
     - 543.9 / 57.4
     - 956.2 / 13.9
     - 0
   * - ``ats_fi_voq_sched`` (69 macros)
     - ``NUM_FI=64 NUM_PLANES=8 VOQ_CELLS=1024``
     - 173,355
     - 95,124
     - 42.9%
     - 2,688 s
     - 165.6 / 59.4
     - 776.3 / 20.0
     - 0
   * - ``ats_fi_reseq`` (217 macros)
     - ``NUM_FI=64 NUM_PLANES=8 EGRESS_CELLS=4096``
     - 239,061
     - 198,302
     - 43.0%
     - 4,038 s
     - 54.0 / 65.0
     - 816.6 / 11.5
     - 0
   * - ``ats_fi_packer`` (80 macros)
     - ``NUM_FI=64``
     - 262,848
     - 112,362
     - 47.3%
     - 1,647 s
     - 53.3 / 20.4
     - 963.3 / 25.4
     - 0

Every unit in the table passed its equivalence proof. The credit scheduler
and both CSRs were measured with the blocked macro pin edges, on the RTL of
main at commit ``40227c5``, each with its own entry of ``PNR_UNITS`` and
``PNR_CORES=2`` on a machine shared with other runs, so their times are
long. Their total negative slack is 0 at both corners, for setup and for
hold. The PE CSR's macros are ``fakeregfile_32x46``. The FI entry
transmitter was laid out again on the same commit with the new sign-off.

The VOQ scheduler and the resequencer were laid out on the RTL of main at
commit ``ca8f0f4`` with ``PNR_CORES=3``, while other jobs kept the
machine's eight cores at a load of about 30, so their times are long and
the VOQ scheduler's equivalence proof took 51 minutes (the resequencer's
took 3). Synthesis gave the VOQ scheduler 124,001 cells, with a layout
estimate that met the clock by 2 ps, and the resequencer 123,890 cells,
19,340 of them registers, with an area of 78,120.6 um2 and an estimate
that met by 6 ps. The total negative slack of both is 0 at both corners,
for setup and for hold. The FI entry transmitter and the PE output
scheduler were laid out again on the same commit with eight cores and gave
the same cells, utilization, slack and DRC figures as in the table.

The session unit was laid out on the RTL of commit ``93261d6`` and the FI
entry receiver on that of commit ``d45a4fe``, whose receiver is the same,
each with ``PNR_CORES=2``. The two runs of ``make pnr`` took 39 s and 71 s.
Their total negative slack is 0 at both corners, for setup and for hold, the
router left no violation, and both routed netlists were proved equal to
their RTL.

The packer was laid out on the RTL of commit ``4c9a577`` with
``PNR_CORES=2``, while other jobs kept most of the machine's cores busy.
Synthesis gave it 155,838 cells, 26,896 of them registers, with an area of
44,532.2 um2, a worst slack of 55.8 ps and a layout estimate that met the
clock by 24 ps. The router left no violation, and the total negative
slack is 0 at both corners, for setup and for hold. The flow's peak memory
was 3.8 GB. The routed netlist was proved equal to its RTL in 4 minutes,
with the 80 macros compared at their pins, and the whole run took 2,063 s.

The submodules of the four large units were laid out on the RTL of commit
``6455060``, each with its own ``make pnr PNR_CORES=2`` on a machine shared
with other runs, at most two layouts at a time. Their total negative slack
is 0 at both corners, for setup and for hold, and every routed netlist was
proved equal to its RTL. The time in the table is that of the layout flow.

.. list-table:: Submodules through ``make pnr`` (slack in ps, area in um2)
   :header-rows: 1

   * - Unit
     - Parent
     - Parameters
     - Cells
     - Core area
     - Utilization
     - Time
     - WC setup / hold
     - BC setup / hold
     - DRC
   * - ``ats_fi_voq_bm_queues`` (41 macros)
     - VOQ buffer manager
     - ``NUM_FI=64 VOQ_CELLS=1024 NUM_QUEUES=520``
     - 250,605
     - 106,609
     - 43.3%
     - 820 s
     - 189.6 / 57.1
     - 1,059.0 / 18.1
     - 0
   * - ``ats_fi_voq_bm_pool``
     - VOQ buffer manager
     - ``VOQ_CELLS=1024 COUNT_WIDTH=9``
     - 36,097
     - 11,810
     - 42.0%
     - 104 s
     - 1,135.8 / 75.5
     - 1,468.7 / 34.2
     - 0
   * - ``ats_fi_voq_bm_column`` (8 macros)
     - VOQ buffer manager
     - ``VOQ_CELLS=1024 BANKS=8 WRITE_QUEUE_DEPTH=2``
     - 28,159
     - 60,037
     - 41.5%
     - 118 s
     - 819.3 / 62.9
     - 1,108.8 / 41.0
     - 0
   * - ``ats_fi_egress_write``
     - Egress
     - ``NUM_FI=64 NUM_PLANES=8``
     - 127,400
     - 36,470
     - 45.8%
     - 271 s
     - 522.5 / 62.5
     - 1,132.8 / 27.4
     - 0
   * - ``ats_fi_egress_pack`` (12 macros)
     - Egress
     - ``PORT=0``
     - 104,956
     - 26,975
     - 50.8%
     - 1,137 s
     - 512.5 / 52.2
     - 1,134.1 / 17.8
     - 0
   * - ``ats_fi_egress_alloc``
     - Egress
     - ``EGRESS_CELLS=4096``
     - 65,617
     - 22,406
     - 42.6%
     - 212 s
     - 457.7 / 78.4
     - 907.8 / 31.4
     - 0
   * - ``ats_fi_egress_queue`` (128 macros)
     - Egress
     - ``EGRESS_CELLS=4096``
     - 61,425
     - 94,127
     - 42.5%
     - 257 s
     - 271.4 / 95.0
     - 1,038.6 / 24.3
     - 0
   * - ``ats_fi_egress_reasm`` (106 macros)
     - Egress
     - ``NUM_FI=64 NUM_PLANES=8 EGRESS_CELLS=4096``
     - 51,149
     - 77,250
     - 42.6%
     - 190 s
     - 548.2 / 78.7
     - 1,088.2 / 36.6
     - 0
   * - ``ats_fi_egress_walk``
     - Egress
     - ``none``
     - 1,867
     - 517
     - 45.6%
     - 61 s
     - 962.1 / 59.6
     - 1,177.1 / 43.6
     - 0
   * - ``ats_fi_egress_account``
     - Egress
     - ``EGRESS_CELLS=4096``
     - 3,170
     - 988
     - 44.6%
     - 47 s
     - 516.4 / 44.4
     - 1,289.1 / 28.0
     - 0
   * - ``ats_fi_egress_read_arb``
     - Egress
     - ``none``
     - 985
     - 214
     - 54.5%
     - 55 s
     - 1,137.8 / 56.6
     - 1,468.9 / 46.3
     - 0
   * - ``ats_pe_buffer_mcast_queues``
     - PE buffer
     - ``NUM_OUTPUTS=16 DEPTH=8 COUNT_WIDTH=11``
     - 136,614
     - 46,109
     - 44.5%
     - 308 s
     - 800.1 / 65.2
     - 1,326.1 / 36.4
     - 0
   * - ``ats_pe_buffer_queues``
     - PE buffer
     - ``NUM_OUTPUTS=16 LANES=2 PTR_WIDTH=10 COUNT_WIDTH=11 QUEUES_PER_OUTPUT=16 QUEUE_INDEX_WIDTH=4``
     - 57,058
     - 16,964
     - 45.5%
     - 173 s
     - 407.1 / 51.7
     - 887.2 / 43.9
     - 0
   * - ``ats_pe_buffer_group`` (8 macros)
     - PE buffer
     - ``LANES=2 PORT_WIDTH=1 GROUP_INDEX_WIDTH=4 ROWS=64 ROW_WIDTH=6 PTR_WIDTH=10``
     - 39,448
     - 36,079
     - 45.0%
     - 364 s
     - 287.2 / 40.1
     - 838.1 / 30.8
     - 0
   * - ``ats_pe_buffer_alloc``
     - PE buffer
     - ``CELL_GROUPS=16 LANES=2 ROWS=64 GROUP_INDEX_WIDTH=4 ROW_WIDTH=6 FREE_COUNT_WIDTH=7 STAGES=1 AHEAD=0 PORT_WIDTH=1``
     - 35,260
     - 12,034
     - 42.8%
     - 158 s
     - 293.5 / 28.8
     - 839.5 / 44.2
     - 0
   * - ``ats_pe_buffer_write``
     - PE buffer
     - ``NUM_LINKS=16 LANES=2 CELL_GROUPS=16 GROUP_INDEX_WIDTH=4 ROW_WIDTH=6 PTR_WIDTH=10 OPENS_WIDTH=4 PHASE_WIDTH=3 OUTPUT_INDEX_WIDTH=4``
     - 33,099
     - 7,211
     - 52.4%
     - 418 s
     - 871.1 / 73.7
     - 1,111.6 / 34.9
     - 0
   * - ``ats_pe_buffer_output``
     - PE buffer
     - ``CELL_GROUPS=16 GROUP_INDEX_WIDTH=4 ROW_WIDTH=6 PTR_WIDTH=10 QUEUES_PER_OUTPUT=16 QUEUE_INDEX_WIDTH=4 COUNT_WIDTH=11``
     - 24,286
     - 5,679
     - 51.3%
     - 96 s
     - 755.8 / 34.0
     - 1,059.1 / 35.6
     - 0
   * - ``ats_pe_buffer_replicate`` (34 macros)
     - PE buffer
     - ``NUM_LINKS=16 LANES=2 PTR_WIDTH=10 QUEUE_DEPTH=8 LANE_SEGMENTS=528 OPENS_WIDTH=4``
     - 22,014
     - 25,748
     - 43.2%
     - 152 s
     - 698.2 / 38.1
     - 1,242.6 / 34.9
     - 0
   * - ``ats_pe_buffer_read_arb``
     - PE buffer
     - ``NUM_OUTPUTS=16 LANES=2 CELL_GROUPS=16 ROW_WIDTH=6 GROUP_INDEX_WIDTH=4 STAGES=1 PHASE_WIDTH=3``
     - 3,515
     - 722
     - 46.4%
     - 49 s
     - 505.7 / 43.3
     - 1,161.6 / 39.7
     - 0
   * - ``ats_pe_input``
     - PE ingress
     - ``NUM_LINKS=16 LINK_INDEX=0``
     - 19,389
     - 5,930
     - 44.1%
     - 81 s
     - 472.1 / 25.1
     - 912.3 / 39.1
     - 0
   * - ``ats_pe_mcast_allow``
     - PE ingress
     - ``NUM_LINKS=16 PE_CELLS=1024``
     - 12,959
     - 3,733
     - 45.4%
     - 90 s
     - 336.4 / 23.2
     - 953.1 / 34.0
     - 0
   * - ``ats_pe_group_table`` (4 macros)
     - PE ingress
     - ``none``
     - 7,461
     - 34,047
     - 40.9%
     - 72 s
     - 1,007.8 / 62.8
     - 1,188.2 / 43.1
     - 0
   * - ``ats_pe_route_table``
     - PE ingress
     - ``NUM_LINKS=16``
     - 1,152
     - 257
     - 43.2%
     - 57 s
     - 1,341.7 / 66.9
     - 1,581.2 / 38.2
     - 0
   * - ``ats_pe_class_stat``
     - PE core
     - ``NUM_LINKS=16``
     - 25,514
     - 8,255
     - 42.5%
     - 84 s
     - 995.0 / 69.2
     - 1,565.3 / 37.5
     - 0

The whole run of each entry, synthesis and the equivalence proof included,
took from 54 s (``ats_fi_egress_account``) to 1,532 s
(``ats_fi_egress_pack``), and 6,839 s for the 24 entries together. The
egress packer's second run, with the hold hook, had a load of about 17 on
the eight cores and took 1,532 s, where its first run had taken 333 s. The
largest peak memory of the flow was 3.7 GB (``ats_fi_voq_bm_queues``). The pin layer hook added M6 and M7 for the PE
buffer's write unit alone (9,157 ports against 7,256 edge tracks). The hold
hook acted on the PE buffer's group and on the egress packer, whose hold
repair after the clock tree had stopped at the buffer cap. The group had
failed without it at -10.8 ps of WC hold. The other submodules were laid
out before the hooks were added, and their logs show that neither hook
would have acted on them.

The resequencer, packer and VOQ scheduler of the first table were laid out
again with both hooks, on the same RTL, in one ``make pnr`` with eight
threads that was stopped by hand in the fourth entry. All three passed,
with their equivalence proofs, and no pin layer was added. The hold hook
acted on the packer alone (from -81.0 ps to 21.2 ps after the clock tree).
The VOQ scheduler was thereby laid out with its dequeue latency as a
parameter.

.. list-table:: Units laid out again with the hooks (slack in ps, area in um2)
   :header-rows: 1

   * - Unit
     - Cells
     - Core area
     - Time
     - WC setup / hold
     - BC setup / hold
     - DRC
   * - ``ats_fi_reseq`` (217 macros)
     - 239,061
     - 198,302
     - 1,732 s
     - 54.0 / 65.0
     - 816.6 / 11.5
     - 0
   * - ``ats_fi_packer`` (80 macros)
     - 263,910
     - 112,362
     - 496 s
     - 168.3 / 32.4
     - 952.3 / 24.2
     - 0
   * - ``ats_fi_voq_sched`` (69 macros)
     - 173,355
     - 95,124
     - 302 s
     - 165.6 / 59.4
     - 776.3 / 20.0
     - 0

The other ten units of the first table have not been laid out again with
the hooks.

Nine entries whose RTL changed in the timing fixes of the flat chips
were laid out again with ``make pnr PNR_CORES=2``, on the RTL with the
fixes of the cell buffer, the PE buffer's queues, ready flags, next-pointer
groups and read choice, the allowance, the CSR counters, the entry switch,
the egress and the VOQ scheduler and queue unit, but before the second
round of fixes in the PE allocator, row groups, output scheduler and class
statistics and in the spray. Eight passed with no DRC violation, every net
routed, setup and hold met at both corners and the equivalence proof
passed.

.. list-table:: Entries laid out again after the first fixes (slack in ps)
   :header-rows: 1

   * - Entry
     - Cells
     - WC setup / hold
     - BC setup / hold
   * - ``fi_voq_bm_column``
     - 30,180
     - 932.4 / 60.8
     - 1,273.1 / 10.7
   * - ``pe_buffer_output``
     - 23,993
     - 771.3 / 30.0
     - 1,071.6 / 37.4
   * - ``pe_buffer_read_arb``
     - 4,380
     - 553.5 / 62.6
     - 1,186.4 / 41.1
   * - ``pe_entry_switch``
     - 70,850
     - 807.7 / 36.5
     - 1,247.1 / 33.9
   * - ``pe_mcast_allow``
     - 15,758
     - 491.1 / 26.3
     - 986.8 / 35.9
   * - ``fi_egress_queue``
     - 61,047
     - 379.9 / 95.3
     - 1,074.5 / 29.2
   * - ``fi_egress_walk``
     - 1,880
     - 1,007.3 / 59.8
     - 1,176.5 / 42.5
   * - ``fi_voq_bm_queues``
     - 246,491
     - 114.5 / 29.7
     - 1,024.4 / 6.3

The ninth, ``pe_buffer_queues``, stopped in the last step, the GDS merge,
because the disk of the machine was full. It passed in the later run below.
Apart from the six entries below, the entries changed in the second round
have not been laid out with those changes.

The FI entry transmitter and receiver and the credit scheduler were laid out
again after the credit loop changes, in one ``make pnr NPROC=1 PNR_CORES=1``
with their three entries of the default list, on a machine shared with other
runs. All three passed with no DRC violation, every net routed, a total
negative slack of 0 for setup and hold at both corners and the equivalence
proof.

.. list-table:: Entries laid out again after the credit loop changes (slack in ps)
   :header-rows: 1

   * - Entry
     - Cells
     - Utilization
     - WC setup / hold
     - BC setup / hold
   * - ``fi_entry_tx``
     - 5,315
     - 47.3%
     - 528.5 / 57.4
     - 950.3 / 36.1
   * - ``fi_entry_rx``
     - 21,585
     - 43.5%
     - 701.2 / 17.3
     - 1,273.5 / 33.9
   * - ``fi_credit_sched`` (28 macros)
     - 80,139
     - 43.6%
     - 312.7 / 22.2
     - 1,110.8 / 15.8

The PE entry switch, queue unit and buffer output were laid out after their
credit loop changes, in one ``make pnr PNR_CORES=3`` with their three entries
of the default list, on a machine shared with five simulation runs. All three
passed with no DRC violation, every net routed, a total negative slack of 0
for setup and hold at both corners and the equivalence proof.

.. list-table:: PE entries laid out after the credit loop changes (slack in ps)
   :header-rows: 1

   * - Entry
     - Cells
     - Utilization
     - WC setup / hold
     - BC setup / hold
   * - ``pe_entry_switch``
     - 74,573
     - 44.8%
     - 929.7 / 58.0
     - 1,180.1 / 30.8
   * - ``pe_buffer_queues``
     - 54,573
     - 44.7%
     - 542.5 / 48.2
     - 950.3 / 42.2
   * - ``pe_buffer_output``
     - 22,514
     - 48.9%
     - 783.3 / 25.6
     - 1,071.7 / 33.7

The plain ``make pnr`` took 38 minutes on eight cores for the thirteen units
of the first table. The 24 entries of the second table took 114 minutes on
two cores of a loaded machine, about 95 minutes with the packer's first
time. From these figures, the whole default list of 37 entries should take
about 80 minutes on eight cores and about 6 hours on two. The whole list has
not been run in one ``make pnr``.

Logic outside the submodules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The logic that each large unit holds outside its submodules is not laid out
by any entry. Its cells below were counted in the netlist of ``make synth``
of the parent at the layout size, with its submodules kept whole
(``SYNTH_KEEP``).

.. list-table:: Logic of the parents outside their submodules
   :header-rows: 1

   * - Parent
     - Cells
     - Registers
     - Logic
   * - ``ats_pe_buffer``
     - 36,071
     - 566
     - Access starts and read kinds per lane, next pointer and release
       registers, next pointer per dequeue, free row total, dynamic
       thresholds, multicast row returns, drop registers, read lane history
       and the slice data mux from the 16 groups to the lanes
   * - ``ats_fi_voq_bm_cellbuf``
     - 14,395
     - 2,331
     - Plane read state, column pair select and cell mux, freed cell
       register, beat output mux (the column entry stands for the 16
       columns)
   * - ``ats_pe_ingress``
     - 1,802, and 32 in each of 16 frame timers
     - 192, and 6 in each frame timer
     - Table request steering, reachability, pause change registers,
       per-link frame timers
   * - ``ats_fi_voq_bm``
     - 1,025
     - 197
     - Free total and queue limit, splice arbiter and register, data slot
       flag, held and in-read counters
   * - ``ats_fi_egress``
     - 548
     - 48
     - Host port phase, dequeue register, read grant steering, credit end
       block, class event registers

The copies that are laid out once differ from the entry only in a constant:
``LINK_INDEX`` of ``ats_pe_input`` and ``PORT`` of ``ats_fi_egress_pack``.
Paths between submodules are timed only by that synthesis with the units
kept, with ideal clocks. Of the five parents, the VOQ buffer manager misses
by 359.7 ps there, from its data slot register ``data_slot_q`` into the
write queues of every cell buffer column (34,170 endpoints), and the
egress by 201.1 ps inside the resequencer and by 1.0 ps from its queue to
the walk units. The PE buffer (27.2 ps) and the PE ingress (56.3 ps) meet.

Macro pin access
~~~~~~~~~~~~~~~~

The credit scheduler and the FI CSR, the first two units laid out with
``fakeregfile_128x64`` macros, failed in the router until M5 was blocked
along the pin edges. The M4 power stripes of this macro start
24 nm behind its 24 nm pins, and ASAP7 asks 72 nm between any wire and metal
25 nm or wider. The router enters a pin either on M4 from outside the macro
or by a via from M5. A via on the outer edge of the pin is clean, but the
router mostly put it on the middle of the pin, and then the M4 pad of the
via, 46 nm long, reaches 11 nm past the pin towards the stripe. On the
credit scheduler the router left 3,571 violations after its third pass, and
2,804 of them were M4 spacing to a fixed shape at the pin edges. They were
spread over 26 of the 28 macros (72 to 156 each) and over all four
orientations. The two macros without any had their
pin edge under an M5 stripe of the core grid, which kept the router's vias
off their pins.

The macro script now blocks M5 over a strip of 120 nm centred on the pin
edge of every macro, the edge track and one track on each side. From the
same global route, the first three passes then left 314 violations in
place of 3,571, and 2 of the 135 left after the fourth were at the pins.
The full run routes the credit scheduler with no violation. A trial that
blocked M4 between the pins and the macro's obstruction instead had made
the first pass worse (17,925 violations against 8,966), because it took
away the only clean way in.

The FI CSR holds 30 of the same macros and failed the same way. Its
earlier figure of 11 violations did not hold when it was run again with the
settings that the credit scheduler failed with: 4,120 violations were left
after the fifth pass, 3,542 of them M4 spacing at the pin edges. With the
blocked pin edges it routes with no violation. The VOQ scheduler, with 69
of these macros, the resequencer, with 217 macros, and the packer, with 80,
routed with no violation at their first layouts, which had the blocked pin
edges from the start.

Units not laid out
~~~~~~~~~~~~~~~~~~

The two units below do not pass. They stand last in the default list of
``make pnr`` (``PNR_FAILING_UNITS``), so ``make pnr`` fails on them until
they pass. You run them alone with ``make pnr
'PNR_UNITS=$(PNR_FAILING_UNITS)'``, or one entry at a time. Each holds 128 ``fakeram7_256x256`` macros, and the
figures come from the logs of their runs on the RTL of commit ``6455060``.

.. list-table:: Units that miss in layout (slack in ps)
   :header-rows: 1

   * - Unit
     - Cells in synthesis
     - Core area
     - Clock latency
     - Hold repair after the clock tree
     - Worst setup after its repair
   * - ``ats_fi_voq_bm_cellbuf``
     - 213,663
     - 967,595 um2
     - 690 to 986 ps
     - Stopped at its cap of 81,869 buffers, 42,093 ends missed before
     - -573.4, from ``pair_select_q`` to ``write_ready``
   * - ``ats_fi_egress_buffer``
     - 133,833
     - 943,262 um2
     - 756 to 1,081 ps
     - Stopped at its cap of 63,390 buffers, 29,483 ends missed before
     - -216.8, from ``done_q`` to ``ret_data``

Both runs were stopped by hand in global routing, after about 20 minutes,
once the repair after the clock tree had given up. Every input has a minimum delay of
111 ps, and the clock tree reaches the registers and macro pins behind the
inputs 600 ps or more later, so hold from the inputs needs more buffers
than the repair may add. The same latency comes off the output budget of
1,778 ps. A second run of the egress buffer, with the core at 65 percent
utilization and a macro halo of 2 um (580,306 um2), gave a latency of 760 to
1,037 ps, so the size of the core is not what sets it. In a third run with both hooks, the hold
hook took the worst hold slack after the clock tree from -875.0 ps only to
-724.1 ps in 1,350 s, with the same worst setup of -216.8 ps, and the run was
stopped by hand in global routing.

The paths that miss are port paths of the RTL, which other designers own:

* ``ats_fi_egress_buffer``: from the read trackers ``done_q`` and the macro
  read data through the bank mux of 16 to the output ``ret_data``, which is
  not registered, and from the inputs ``slice_wr_data`` and
  ``slice_wr_cell`` straight to the macro pins of all 16 banks.
* ``ats_fi_voq_bm_cellbuf``: from the plane read state ``pair_select_q``
  through the column pair select and each column's bank conflict check to
  the output ``write_ready``, and from the write inputs straight to the
  write queues and macro pins of the 16 columns.

The cell buffer is laid out by one of its columns instead
(``ats_fi_voq_bm_column``), which passes. Its own logic outside the columns
is listed under Logic outside the submodules above. The egress buffer has
no submodule but its RAM wrapper, so it is not laid out.

Before ``make pnr`` was wired, the flow was started by hand on the whole PE
netlist at 16 links with ``NUM_CORES=4`` and a limit of 20 minutes.

.. list-table:: PE at 16 links in the layout flow
   :header-rows: 1

   * - Step
     - Time
     - Result
   * - Netlist import
     - 23 s
     - 1,627,096 cells and 128 SRAM macros
   * - Floorplan
     - 5 min 11 s
     - Core of 1,106,195 um2 at 40 % utilization, 10.7 GB of memory
   * - Macro placement
     - over 14 min
     - Not finished when the limit was reached

The floorplan's timing report shows a recovery slack of about -31 ns on
the reset pins, because the reset tree is not buffered until placement.
The flow must be cut down before it is wired into ``make pnr``, because one
run can't reach placement within the limit at this size. By the synthesis
report, about half of the PE's gates come from the indexed reads in
``ats_pe_buffer`` and a fifth from the elastic buffers, which are held in
flops.
