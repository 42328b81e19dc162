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
The PE top at 16 links was measured on the merged RTL. Every other unit was
measured on its own branch of the work just before it was merged. The two
VOQ scheduler rows come from the two changes that were merged into it (the
new session at 1,024 cells, the control refresh at full size), and the
merged scheduler has not been synthesized.

.. list-table:: Units that meet 450 MHz
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells
     - Registers
     - Area
     - Worst slack
     - Worst path
   * - ``ats_pe_top``
     - ``NUM_LINKS=16 PE_CELLS=1024``
     - 1,320,270
     - 315,790
     - 415,924.8
     - 63.9
     - A replication segment register to a class refusal count
   * - ``ats_link``
     - none
     - 17,806
     - not recorded
     - not recorded
     - 198.5
     - not recorded
   * - ``ats_fi_packer``
     - ``NUM_FI=64``
     - 147,792
     - 24,976
     - 43,340.1
     - 64.4
     - ``b_close_q`` to ``c_idle_expired_q``
   * - ``ats_fi_voq_bm``
     - ``NUM_FI=64 VOQ_CELLS=1024``
     - 504,793
     - 100,430
     - 429,631.1
     - 24.3
     - Back-to-back dequeues into the next-cell read
   * - ``ats_fi_voq_sched``
     - ``NUM_FI=64 VOQ_CELLS=1024``
     - 123,661
     - 23,813
     - 37,665.1
     - 150.1
     - ``read_balance`` to ``kept3_q``
   * - ``ats_fi_voq_sched``
     - ``NUM_FI=64``
     - 131,020
     - 23,811
     - 175,122.7
     - 49.1
     - Changed request set to the next-sequence macro read
   * - ``ats_fi_spray``
     - ``NUM_FI=64``
     - 112,061
     - 29,925
     - 16,696.9
     - 58.2
     - ``usable_q`` to ``staged_table_q``
   * - ``ats_fi_reseq``
     - ``NUM_FI=64`` (``syn/synth_fi_reseq.f``)
     - 93,994
     - 16,068
     - 56,290.3
     - 86.9
     - Block RAM to the skip FIFO
   * - ``ats_fi_egress``
     - ``NUM_FI=64``
     - 591,007
     - 121,199
     - 342,980.8
     - 13.8
     - Sweep block RAM through the stall to the visit register
   * - ``ats_fi_credit_sched``
     - ``NUM_FI=64``
     - 46,955
     - 9,589
     - 14,474.8
     - 49.6
     - Stage 3 flow to the GRANT changed-FIFO count
   * - ``ats_fi_session``
     - ``NUM_FI=64 NUM_PLANES=8``
     - 7,315
     - 1,194
     - 1,003.9
     - 864.2
     - Received session entry to a peer timer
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
     - 14,119
     - 3,973
     - 2,098.2
     - 543.9
     - ``node_id`` to a plane FIFO
   * - ``ats_fi_entry_tx``
     - ``NUM_FI=64 NUM_PLANES=8``
     - 2,243
     - 416
     - 292.1
     - 145.5
     - Route register through the open bit and the plane choice to the route
       register

The PE top at 16 links meets the clock by 93 ps in the layout estimate. It
went from -564.6 ps to this figure when each counter RAM bank of the CSR got
its own read address register, loaded in the APB setup phase, and the read
choice was split into stages of two read lanes.

.. list-table:: Units that miss 450 MHz
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells
     - Registers
     - Area
     - Worst slack
     - Worst path
   * - ``ats_pe_top``
     - ``NUM_LINKS=32 PE_CELLS=2048``
     - 2,479,578
     - 557,722
     - 788,340.9
     - -129.8
     - A group's ``stage_row_q`` into the write allocator's free ring

The 32-link figure was taken before the multicast datapath was merged, on
the unicast buffer, and went from -1,428.6 ps when the read choice was
staged. Its layout estimate meets the clock by 99 ps. The read choice alone
at 64 links misses by 107 ps with 444 ps port delays, and has not been
measured in the chip at 64 links.

Fixes
-----

Every fix keeps the function at the unit's ports and its latency. The unit
tests of each unit were run after its fixes and all pass.

.. list-table:: Paths fixed in the RTL
   :header-rows: 1

   * - Unit and file
     - Failing path
     - Fix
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
       ``ats_fi_credit_sched_grant.sv`` and
       ``ats_fi_credit_sched_select.sv``
     - Stage 3 flow, through the end write match and the fresh flag lookup,
       to the pool, total and class rooms
     - The end write that stage 3 meets and the fresh flag of the flow are
       both known a cycle early, and are matched and registered in stage 2.
       The rooms add a negated change that is chosen, not computed, after
       the decision, in a prefix adder.

The compare tree was proved equal to the package functions ``count_ahead``
and ``seq_after``, and the prefix adder to the plain sum, each by a SAT proof
on a miter that is not kept in the repository. The link's design note still describes the entry queue as a shift
register and should be brought in line with the ring.

Other checks
------------

Verilator's lint with ``-Wall`` and slang are clean on both shipped builds,
with and without the macros. ``make elab`` passes on both, with no read
reported that can pass the end of an array.

Layout
------

The layout is run by the OpenROAD flow scripts with ``syn/config.mk``, which
takes the netlist of ``make synth``. ``make pnr`` is not wired yet, so the
flow was started by hand on the PE netlist at 16 links with ``NUM_CORES=4``
and a limit of 20 minutes.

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
