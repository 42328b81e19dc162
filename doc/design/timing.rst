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
parameters given, after the fixes described in the next section. Area is in
um2 and slack in ps.

.. list-table:: Units that are finished
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells
     - Registers
     - Area
     - Worst slack
     - Worst path after the fixes
   * - ``ats_pe_top``
     - ``NUM_LINKS=16 PE_CELLS=1024``
     - 1,627,096
     - 355,295
     - 437,666.0
     - 33.7
     - Link receiver, ``control_r2`` to ``control_body_r3``
   * - ``ats_link``
     - none
     - 43,306
     - 11,066
     - 6,570.6
     - 235.1
     - Link state to the received entry queue
   * - ``ats_fi_credit_sched``
     - ``NUM_FI=64``
     - 47,158
     - 9,085
     - 14,323.0
     - 64.0
     - Taken count RAM output to ``p3_static_ok_q``
   * - ``ats_csr`` (PE)
     - ``IS_PE=1 NUM_LINKS=64 PE_CELLS=4096``
     - 22,074
     - 3,116
     - 3,390.7
     - 140.5
     - Counter RAM output to the read bypass
   * - ``ats_csr`` (FI)
     - ``IS_PE=0 NUM_FI=64 NUM_PLANES=8 VOQ_CELLS=32768``
     - 10,212
     - 2,328
     - 1,505.4
     - 250.6
     - Counter read index to ``apb_prdata``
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

The filelists are ``rtl/pe.f`` for the PE, ``syn/synth_link.f``,
``syn/synth_fi_credit_sched.f``, ``syn/synth_csr.f`` and
``syn/synth_fi_entry.f`` for the others in the order of the table. Before the
fixes the PE missed by 91.9 ps (1,619,711 cells), the link by 72.6 ps and the
credit scheduler by 415.8 ps. The CSR block met the clock in both variants
without a change.

The other FI units are still being designed. They were synthesized for a
report only, with the filelist ``rtl/fi.f`` and the top named.

.. list-table:: Units still in design
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells
     - Registers
     - Area
     - Worst slack
     - Worst path
   * - ``ats_fi_packer``
     - ``NUM_FI=64``
     - 93,483
     - 20,040
     - 29,647.3
     - -511.1
     - Lane history queue to the read enable of the lane table macro
   * - ``ats_fi_voq_bm``
     - ``NUM_FI=64 VOQ_CELLS=1024``
     - 310,797
     - 67,511
     - 403,400.2
     - -675.3
     - ``d2_left_q`` to the read data of a next-pointer flop RAM
   * - ``ats_fi_voq_sched``
     - ``NUM_FI=64 VOQ_CELLS=1024``
     - 112,494
     - 23,145
     - 36,326.2
     - -619.9
     - Engine ``op4_q`` to the credit balances
   * - ``ats_fi_spray``
     - ``NUM_FI=64``
     - 104,362
     - 27,705
     - 15,402.1
     - -245.3
     - Port ``sched_spray_mcast_head`` to ``class_plane_q``
   * - ``ats_fi_reseq``
     - ``NUM_FI=64``
     - 74,336
     - 13,174
     - 47,729.0
     - -1,573.4
     - Append stage plane to the output skid register
   * - ``ats_fi_egress``
     - ``NUM_FI=64``
     - not built
     -
     -
     -
     - Synthesis stops, because ``beat_q`` in ``ats_fi_egress_pack`` is a
       memory of 8,192 bits, over the limit of 4,096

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

Verilator's lint with ``-Wall`` and slang are clean on ``ats_link``,
``ats_fi_credit_sched`` and ``ats_pe_top``, with and without the macros.
``make elab`` on the PE build reports two findings, both SV-276 in
``ats_csr.sv`` (the reads of ``unit_reg_present`` and ``unit_reg_q`` by an
index that can pass the 56 registers). They were reported before these fixes
as well. The index is checked against the count before the read is used,
but the finding fails the target until the arrays are sized to a power of
two or the read is written another way.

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
