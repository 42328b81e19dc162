Unit interfaces
===============

This chapter fixes the ports between the units of both variants. The types are
in ``ats_pkg``. Every unit takes ``clk`` and the active-low asynchronous reset
``rst_n`` (already synchronized by the top), and the shared frame timing
``frame`` (``frame_t``) from the one ``ats_frame_timer`` of the chip. A port
named ``x_valid`` with no ``x_ready`` can never be refused: the receiver must
take it in that cycle.

Frame timing
------------

Every chip runs one 33-cycle frame. Cycle 32 is the control slot, and cycles 0
to 31 are data slots 0 to 31 (``frame.data_slot_index``). The FI ingress
datapath advances only on data slots. A link with phase ``p`` (the plane number
in an FI, the link number modulo 8 in a PE) starts a cell transmission only in
data slots whose index is ``p`` modulo 8, so each link moves at most one cell
per eight data slots and four cells per frame. A cell whose eight beats reach
the control slot simply pauses for that cycle.

The FI reads a cell for plane ``p`` from the cell buffer in data slots whose
index is ``p + 1`` modulo 8. Its beat 0 then reaches the link in the link's
ready cycle, three data slots before the next phase slot. Because the plane
phases differ, the FI starts at most one cell read per data slot, and in any
data slot ``s`` plane ``p`` reads beat ``(s - p - 1) mod 8`` of its cell, so
the eight planes always read eight different beats.

Plane link (``ats_link``)
-------------------------

One instance per plane in the FI and one per link in the PE.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``cfg``
     - in
     - ``link_cfg_t``
     - Identity, enable, CRC error limit and window, entry refresh interval.
   * - ``link_pcs_tx``
     - out
     - ``pcs_beat_t``
     - Beat to the PCS, one per cycle or none.
   * - ``pcs_link_rx``, ``pcs_link_lock``
     - in
     - ``pcs_beat_t``, logic
     - Beat from the PCS and its lock indication.
   * - ``tx_cell_ready``
     - out
     - logic
     - High in the one cycle per eight data slots in which a cell may start,
       three data slots before the link's phase slot, while the link is UP.
   * - ``tx_beat_valid``, ``tx_beat``
     - in
     - logic, ``cell_beat_t``
     - Beats of one cell, header first with its cell CRC in place, sent on
       unchanged. A producer gives beat 0 only while ``tx_cell_ready`` is high
       and the other seven on the cycles that follow, leaving out at most the
       control-slot cycle.
   * - ``tx_entry_valid``, ``tx_entry``, ``tx_entry_ready``
     - in, in, out
     - ``ctrl_entry_t``
     - Addressed entries to pack into control beats.
   * - ``tx_local``
     - in
     - ``link_local_t``
     - Link-local state to advertise (pause in an FI, reachability and
       multicast allowance in a PE), refreshed by the link itself.
   * - ``rx_beat_valid``, ``rx_beat``
     - out
     - logic, ``cell_beat_t``
     - Received cell beats as they arrive, eight from ``sop`` to ``eop`` with
       at most one gap of one cycle. A cut cell is completed with filler
       beats.
   * - ``rx_cell_good``
     - out
     - logic
     - With the ``eop`` beat, 1 when the cell's CRC matched. A consumer links
       a cell only when it is 1.
   * - ``rx_entry_valid``, ``rx_entry``
     - out
     - logic, ``ctrl_entry_t``
     - Received addressed entries, at most one per cycle. The link holds them in
       an eight-entry queue and drops on overflow (counted).
   * - ``rx_local``, ``peer``
     - out
     - ``link_local_t``, ``peer_identity_t``
     - The last link-local state and hello identity received.
   * - ``state``
     - out
     - ``link_state_e``
     - DOWN, TRAINING or UP.
   * - ``events``
     - out
     - ``link_events_t``
     - One-cycle pulses for the statistics.

The cell CRC is formed once by the FI and checked by every receiver. The link
never computes or inserts it, and it holds no cell in either direction. Cells
and addressed entries are sent only while the link is UP.

FI units
--------

Packer and VOQ buffer manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ats_fi_packer`` takes the four host ports and writes chunks into the cell
buffer of ``ats_fi_voq_bm``. The two are designed together and their shared
port is private to them. Toward the rest of the FI they present:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``bm_sched_seg_valid``, ``bm_sched_seg``
     - out
     - ``seg_enqueue_t``
     - A whole segment was spliced onto a queue tail (at most one per cycle).
   * - ``sched_bm_deq_valid``, ``sched_bm_deq``
     - in
     - ``dequeue_req_t``
     - Dequeue the head cell of a queue. The scheduler only dequeues from a
       queue that holds a spliced cell it has not yet dequeued. One per cycle,
       back to back on one queue allowed.
   * - ``bm_sched_deq_valid``, ``bm_sched_deq``
     - out
     - ``dequeue_rsp_t``
     - The dequeued cell, in request order, ``BM_DEQ_LATENCY`` cycles after
       the request.
   * - ``spray_bm_read_valid``, ``spray_bm_read``
     - in
     - ``cell_read_t`` per plane
     - Start reading a cell for plane ``p``, only in a data slot whose index
       is ``p + 1`` modulo 8.
   * - ``bm_spray_beat_valid``, ``bm_spray_beat``
     - out
     - ``cell_beat_t`` per plane
     - Beat ``b`` of a read started in data slot ``s`` comes out in data slot
       ``s + BM_READ_LATENCY + b`` (control slots skipped).
   * - ``spray_bm_free_valid``, ``spray_bm_free``
     - in
     - ``cell_read_t``
     - Return a cell to the free list after its read or discard, at most one
       per cycle.
   * - ``bm_host_stop``
     - out
     - ``N_Q`` bits
     - Stop per queue toward the hosts, placed on ``fi_host_stop`` by the top.

The cell read out carries its CRC in the header, computed by the packer with
``seq``, ``epoch`` and ``seg_len`` zero. Chunks past ``num_chunks`` read as
zero. The unit that stamps those fields must fold their CRC terms into the
header's ``crc``.

VOQ scheduler (``ats_fi_voq_sched``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``sched_spray_desc_valid``, ``sched_spray_desc``
     - out
     - ``cell_desc_t``
     - At most one cell per data slot, issued only against credit.
   * - ``spray_sched_room``
     - in
     - logic per destination FI
     - The plane that the destination's allocator picks next has room.
   * - ``spray_sched_planes_up``
     - in
     - count
     - Healthy planes, for the issue rate limit of four cells per frame each.
   * - ``spray_sched_discard_valid``, ``spray_sched_discard``
     - in
     - ``discard_note_t``
     - A unicast cell discarded at a dead plane, to be named in a discard entry.
   * - ``hub_sched_entry_valid``, ``hub_sched_entry``
     - in
     - ``ctrl_entry_t``
     - Grant entries addressed to this FI.
   * - ``sched_hub_entry_valid``, ``sched_hub_entry``, ``hub_sched_entry_ready``
     - out, out, in
     - ``ctrl_entry_t``
     - Request, status and discard entries to send.

The scheduler takes the dequeue answer any fixed number of cycles from 2 to
4 after its request, set by its ``DEQ_LATENCY`` parameter. It keeps the
sequence number of each request in a four-entry FIFO until the answer comes.
At one request per cycle a latency of L finds L - 1 of them there when the
next one comes, and the FIFO takes none while it is full. A register
on the request or on the answer between the two units therefore loses
nothing, as long as the top adds it to ``DEQ_LATENCY``. The scheduler's
checker asserts that every request is answered exactly ``DEQ_LATENCY``
cycles later and that no answer comes without one.

Spray allocator and plane queues (``ats_fi_spray``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The spray owns one round-robin pointer per destination over the healthy-plane
mask (local link UP and PE reachability), the plane queues, the per-plane cell
read at the plane phase, the header stamp and the release. Its plane side
drives ``ats_link`` ``tx_beat`` directly. It merges ``header_stamp_t`` into
beat 0 and folds the stamped fields into the cell CRC. A cell starts on the
link only in a cycle where ``tx_cell_ready`` is high, and its eight beats
follow on consecutive cycles, except that the control slot is skipped.

Entry hub (``ats_fi_entry_rx``, ``ats_fi_entry_tx``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ats_fi_entry_rx`` merges the received addressed entries of every plane and
sends grants to the scheduler, requests, status and unicast discards to the
credit scheduler, and multicast discards to the egress, at most one entry per
cycle to each, from peers whose session is UP only. Session entries go to
``ats_fi_session``. ``ats_fi_entry_tx`` spreads the session entries and the
entries of the scheduler and the credit scheduler over the links that are UP
and whose PE reaches the target FI, in round robin, and drops a scheduler's
entry to a peer whose session is not UP.

Sessions (``ats_fi_session``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ats_fi_session`` keeps the session state with every peer FI, sends the
session entries, drives ``session_open`` to the entry hub and the egress, and
flushes the egress, the VOQ scheduler and the credit scheduler, one peer at a
time. It holds every plane link DOWN for 16,384 cycles after reset.

Resequencer, egress and credit scheduler
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ats_fi_egress``, which holds ``ats_fi_reseq``, takes the ``rx_beat``
streams of every plane link with the ``rx_cell_good`` flag of each last beat,
the link states, and the status and discard entries of the credit scheduler.
It also takes the session unit's flush of one source
(``session_egress_flush_valid``, ``session_egress_flush_source``, answered by
``egress_session_flush_ready`` in the cycle it is taken) and a vector of the
open sources (``session_egress_source_open``). Until the session unit is
built, the top ties the flush off and every source open. ``ats_fi_credit_sched`` takes the request, status and discard
entries from ``ats_fi_entry_rx``, gives grant entries to ``ats_fi_entry_tx``,
and takes one ``credit_end_t`` per cycle from the egress for every unicast cell
written into the egress buffer, dropped, or declared lost, together with the
unicast occupancy per class.

PE units
--------

``ats_pe_ingress`` holds one ``ats_link`` per link, the header check, the
route and group tables, the elastic buffers and the control entry switch.
``ats_pe_buffer`` starts at most ``ceil(NUM_LINKS/8)`` cell writes and as many
cell reads per cycle, queues a cell only after the link's CRC verdict at its
last beat, and feeds a two-cell prefetch buffer per output.
``ats_pe_out_sched`` chooses, per output, the class and queue of the next
cell.

CSR
---

``ats_csr`` is an APB4 slave. It drives ``fi_cfg_t`` or ``pe_cfg_t``, issues
``table_req_t`` requests to the unit that owns a table, and collects the event
pulses of every unit into counters and error status bits.

Each event input is a packed struct of one-cycle pulses, defined in the CSR
section of ``ats_pkg``. The block registers every input once. An array whose
events can all fire in one cycle (links, classes, host ports, PE outputs and
classes) counts into small pre-counters, which a rotating flush adds into a
RAM of 64-bit counters by a pipelined read-modify-write. A counter read is
decoded in the APB setup phase, and its RAM address is registered then, one
register for each RAM bank of up to eight fields, so that the macro pins are
driven from flops. Each VOQ array takes
one event per cycle with a queue index and is kept in two RAM copies, one
updated by a read-modify-write that forwards the last three writes, and one
read by the APB, so that neither waits for the other.

.. list-table:: Event inputs
   :header-rows: 1

   * - Input
     - Chip
     - Events
     - Driven today by
   * - ``link_events_t``, one per link
     - both
     - Cells and control beats sent and received, CRC errors, link down,
       down on the CRC error limit, entries dropped
     - Every ``ats_link``
   * - ``fi_voq_stat_t``
     - FI
     - Segment spliced (queue, cells), cell dequeued (queue), cells refused at
       admission (queue, cells)
     - The buffer manager's splice and dequeue outputs. Admission drops are
       not connected.
   * - ``fi_host_stat_t``, one per host port
     - FI
     - Beats in and out with their bytes, packet ends, class out, packet drop
       and its reason
     - The host port handshakes and the packer's drop pulse. The drop reason
       is not connected.
   * - ``fi_class_stat_t``
     - FI
     - Per class: cells delivered (two bits, up to two a cycle), paused (a
       level, each rise counts), packet discarded, cell declared lost,
       multicast cell dropped for room
     - The egress (``class_events``)
   * - ``fi_plane_stat_t``, one per plane
     - FI
     - Entry dropped by the hub's receive queue
     - The entry hub
   * - ``fi_chip_stat_t``
     - FI
     - Entries dropped for want of a plane, by the credit scheduler, and by
       the VOQ scheduler
     - The entry hub and both schedulers. The egress's discard numbers
       outside the window count with the credit scheduler's drops.
   * - ``fi_error_events_t``
     - FI
     - Loss declared, quiet drop, CRC limit, reassembly timeout, multicast
       room drop, plane queue over bound, credit conservation violated
     - The egress (loss, quiet drop, reassembly timeout, multicast room drop)
       and the credit scheduler (conservation). The others are not connected.
   * - ``pe_input_events_t``, ``pe_output_events_t``, one per link
     - PE
     - Header, elastic, down and full drops, entry drops
     - The PE core
   * - ``pe_class_stat_t``, one per link
     - PE
     - Cells sent, refused and dropped per output and class
     - The PE core (cells sent, by the class in the header). Refusals and
       full drops by class are not connected.
   * - ``pe_error_events_t``
     - PE
     - CRC limit, multicast room drop
     - The PE top (CRC limit, from the links' ``crc_limit``). The multicast
       room drop is not connected.
   * - ``pe_link_stat_t``, one per link
     - PE
     - Multicast drops without allowance, pause received
     - Not connected

``pe_class_stat_t`` carries one class of each kind per output and cycle. A
refusal or full drop comes with its cell count (up to 15), and the CSR block
adds that count. The cell sent is always one.

Common library
--------------

``ats_crc32_beat`` takes 256-bit beats on ``beat_valid`` and ``beat_data``,
and from the cycle after each beat ``crc_state`` is the finished CRC-32 of
IEEE 802.3 (complemented) of the bytes of the beats since the last beat with
``beat_first``, that beat included, byte ``i`` of a beat being bits
``8*i+7:8*i``. It is zero after reset.
