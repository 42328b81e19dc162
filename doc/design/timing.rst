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
Most units were measured on their own branch of the work just before it was
merged. The FI cell read now starts one data slot after the plane's phase
slot, a change of one compare that came after the spray was measured.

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
     - 17,836
     - 3,818
     - 2,736.4
     - 143.1
     - Link state to the received entry queue
   * - ``ats_fi_packer``
     - ``NUM_FI=64``
     - 145,902
     - 24,770
     - 43,117.9
     - 42.7
     - Input skid register to ``b_read_queue_q``
   * - ``ats_fi_voq_bm``
     - ``NUM_FI=64 VOQ_CELLS=1024``
     - 395,520
     - 87,441
     - 413,490.7
     - 8.9
     - ``d2_in_segment_q`` to the segment-link table read (back-to-back dequeues)
   * - ``ats_fi_voq_sched``
     - ``NUM_FI=64 VOQ_CELLS=1024``
     - 122,108
     - 23,679
     - 37,459.2
     - 50.1
     - ``op0_q`` to ``state_known_q``
   * - ``ats_fi_voq_sched``
     - ``NUM_FI=64``
     - 129,839
     - 23,799
     - 175,051.8
     - 63.6
     - ``state4_q`` to the state RAM write data
   * - ``ats_fi_spray``
     - ``NUM_FI=64``
     - 111,552
     - 29,837
     - 16,620.7
     - 14.2
     - ``usable_q`` to ``staged_table_q``
   * - ``ats_fi_reseq``
     - ``NUM_FI=64``
     - 89,699
     - 15,434
     - 55,673.9
     - 39.3
     - ``queue_q[0]`` to ``release_cell_q``
   * - ``ats_fi_credit_sched``
     - ``NUM_FI=64``
     - 47,250
     - 9,086
     - 14,326.7
     - 3.1
     - Stage 3 flow to the class room
   * - ``ats_csr`` (FI)
     - ``IS_PE=0 NUM_FI=64 NUM_PLANES=8 VOQ_CELLS=32768``
     - 67,580
     - 17,651
     - 18,647.4
     - 83.4
     - VOQ counter bank forwarding select to its sum
   * - ``ats_csr`` (PE)
     - ``IS_PE=1 NUM_LINKS=64 PE_CELLS=4096``
     - 156,375
     - 31,392
     - 32,055.7
     - 34.4
     - Output and class counter flush, 64-bit add
   * - ``ats_fi_entry_rx``
     - ``NUM_PLANES=8``
     - 13,709
     - 3,842
     - 2,035.6
     - 348.2
     - ``node_id`` to a plane FIFO
   * - ``ats_fi_entry_tx``
     - ``NUM_FI=64 NUM_PLANES=8``
     - 1,787
     - 299
     - 225.6
     - 469.4
     - Route register to ``tx_entry_valid``

The PE at 16 links meets the clock by the layout estimate (113 ps to spare)
but not by the slack without repair, which the target counts. Before the
read lanes, the PE at 16 links had 1,623,231 cells, and a run at 32 links did
not finish. The 32-link figure was taken one commit before the last change to
the PE read request.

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
     - ``NUM_LINKS=16 PE_CELLS=1024``
     - 1,143,081
     - 279,957
     - 387,328.2
     - -564.6
     - Counter sweep flag of the CSR's PE class counters through unbuffered nets of fan-out 35 to the counter RAM read enables
   * - ``ats_pe_top``
     - ``NUM_LINKS=32 PE_CELLS=2048``
     - 3,262,151
     - 783,151
     - 900,944.9
     - -1,428.6
     - Read choice chain over four read lanes (``fill_cell_q`` to ``group_row_q``)
   * - ``ats_fi_egress``
     - ``NUM_FI=64``
     - 557,217
     - 116,506
     - 337,468.8
     - -316.1
     - A bank's taken-row register through the free search and the read grant
       to a walker's ``look_q``

The CSR's counters at 16 links map to small register-file macros whose read
enables are driven from one flag with no buffering until layout. The egress
went from -1,259.8 ps to -316.1 ps when its append stage, reassembly context
and queue tails were pipelined. The resequencer's figure above was taken
before its append stage gained that register, and has not been measured
since.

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
with and without the macros. ``make elab`` passes on both, and reports without
failing the reads that can pass the end of an array listed in the known
issues.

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
