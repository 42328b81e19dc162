Plane link and FI entry hub design
==================================

The plane link (``ats_link``) sits between a PCS and the core of either chip.
Its transmitter holds two cells and a few addressed entries and builds one
beat per cycle, two cycles ahead of the wire. Its receiver frames the incoming
beats, checks the CRC of cells and control beats with one XOR tree, holds a
cell until its CRC is known and then delivers it in eight consecutive cycles.
A small state machine runs DOWN, TRAINING and UP. The FI entry hub
(``ats_fi_entry_rx`` and ``ats_fi_entry_tx``) connects the addressed entries of
all plane links to the two schedulers of the FI.

The behaviour at the ports is specified in the plane link chapter of the
specification. This note covers how it is built.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``ats_link``
     - The four parts below and the error pulse spreader. ``rtl/link/link.f``
       lists the files.
   * - ``ats_link_tx``
     - Cell intake and CRC, the two-cell buffer, the addressed entry queue,
       the link-local entries, the beat planner and the beat builder
   * - ``ats_link_rx``
     - Input register, framing, the shared CRC tree, the two-cell store and
       the delivery counter
   * - ``ats_link_rx_control``
     - Decode of good control beats, ``rx_local`` and ``peer``, the
       eight-entry received queue and the drop pulse spreader
   * - ``ats_link_state``
     - Link state, silence counter, CRC error window, HELLO count and the
       DOWN hold
   * - ``ats_fi_entry_rx``
     - Per-plane sorting, two four-entry FIFOs per plane and two round-robin
       merges
   * - ``ats_fi_entry_tx``
     - Two input FIFOs, the source alternation and one route stage with a
       round-robin plane choice

Transmitter
-----------

The producer's beats are counted at the port, so the buffer slot and beat
number of each beat are known in the cycle it arrives. The beat is registered
(stage I1) and written into the slot in the next cycle, where the running CRC
is also advanced. At the last beat the CRC is stored beside the slot. The
slot's full flag is set from the port side in the cycle the last beat arrives,
so the planner can see it one cycle later, which is when the stored CRC is
ready for the builder.

The planner (stage P) decides in cycle t - 2 what the wire carries in cycle
t. It computes the slot index of cycle t from the frame cycle, and chooses a
control beat in the control slot, the next beat of the cell being sent, the
first beat of a full cell in a phase slot, an extra control beat when entries
wait, or nothing. For a control beat it also chooses the entries: addressed
entries from the head of the queue, then link-local entries from the rotation
pointer. The builder (stage F) in cycle t - 1 either reads the beat from the
buffer and puts the stored CRC into beat 0, or packs the four entries and
computes the control beat CRC. The result is registered onto the wire.

A new cell may be written into the slot that is being sent. This is safe
because a slot's full flag clears when its send starts, the producer's beats
reach the buffer one cycle after the port, and the planner never stalls except
for the one control slot inside a cell. Beat ``b`` of the new cell is
therefore always written in or after the cycle in which beat ``b`` of the old
cell is read, and a read in the cycle of the write returns the old value.

The addressed entry queue holds four entries in a shift register, so a
control beat can take up to four in one cycle while one new entry enters.

Receiver
--------

.. list-table:: Receive pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - R1
     - Register the PCS beat and lock
   * - R2
     - Framing from ``valid``, ``control`` and ``sop``, cut and orphan
       detection, beat number
   * - R3
     - CRC tree (seed 0 for a control beat or beat 0, else the running CRC),
       store the beat, compare at beat 7 or for a control beat
   * - R4
     - Control beat decode, link-local updates, entry queue push
   * - Delivery
     - One beat per cycle from the store to the output register

The store has two slots. The write slot changes only when a good cell is
accepted, so a bad or cut cell is overwritten by the next one. Good cells end
at least eight cycles apart, so a delivery always ends before the next one
starts, and beat ``b`` of the cell after next is written at least nine cycles
after beat ``b`` of the delivered cell was read.

Error counts reach the state machine as a two-bit number per cycle, one for a
framing error from R2 and one for a CRC error from R3. The ``crc_error`` event
spreads them into one pulse per error through a saturating counter.

State machine
-------------

``ats_link_state`` takes the registered lock, a beat-seen flag from R1, the
error count and the HELLO of the last good control beat. The silence counter
counts cycles without a beat while the link is not DOWN. The CRC window opens
at the first error, counts its age up to ``crc_error_window`` and adds the
errors it sees. All causes of DOWN act on the state register in the same
cycle, which gives the reaction times in the specification.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Per cycle, worst case
   * - Transmit cell buffer
     - 2 x 8 x 256 bits, flops
     - One beat written, one beat read
   * - Receive cell store
     - 2 x 8 x 256 bits, flops
     - One beat written, one beat read
   * - Transmit entry queue
     - 4 x 56 bits, flops
     - One entry in, up to four out
   * - Received entry queue
     - 8 x 56 bits, flops
     - Up to four entries in, one out
   * - Entry hub FIFOs
     - 2 x ``NUM_PLANES`` x 4 x 56 bits and 2 x 2 x 56 bits, flops
     - One entry in and one out each

No array is larger than 4,096 bits, so none uses a RAM wrapper. Each link
holds about 11,000 flops, most of them the two cell arrays. A PE of 64 links
holds 64 of them.

FI entry hub
------------

``ats_fi_entry_rx`` sorts each plane's received entry by its destination and
type into a grant FIFO or a credit FIFO of that plane, and counts other
entries as foreign. A full FIFO drops the entry and counts it. Two
``ats_arb_rr`` arbiters pick one grant and one credit entry per cycle, and the
picks are registered.

``ats_fi_entry_tx`` registers the two sources through two-entry FIFOs, so
their ready signals are flops. The source arbiter alternates when both have
an entry. The route stage holds one entry, finds the planes that are UP and
reach its destination, and offers it to the round-robin arbiter over those
that are also ready. Because a plane is only chosen when its link is ready, a
valid on ``tx_entry`` is always taken in the same cycle. An entry with no
eligible plane is dropped and counted. One with eligible planes that are all
busy waits.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Checker
     - Properties
   * - ``ats_link_chk``
     - Producer starts only when ready, sop and eop on the right beats,
       ``tx_entry`` handshake, known wire flags, control beats carry sop,
       a control beat in every control slot while on, silence while off,
       cells start only in phase slots, cell beats only when the state two cycles before was UP, extra
       control beats only when UP, delivered cells are eight consecutive
       beats, UP only from TRAINING, DOWN held one frame, not UP without
       lock and enable, ``went_up`` and ``went_down`` match the state
   * - ``ats_link_tx_chk``
     - No beat written into a full slot, a send starts only from a full slot
       and not during another, nothing held after leaving UP, entry queue
       bounds
   * - ``ats_link_rx_chk``
     - Deliveries never overlap, no beat stored into the slot being
       delivered
   * - ``ats_link_rx_control_chk``
     - Queue bound, kept entries fit, drops only when full, kept plus dropped
       equals offered, one entry out per cycle while held
   * - ``ats_fi_entry_rx_chk``
     - Outputs carry only this FI's entries of the right types, drop events
       only for real entries and never twice
   * - ``ats_fi_entry_tx_chk``
     - Source handshakes, at most one plane per entry, and that plane is
       ready, UP and reaches the destination

Tests
-----

The link testbench (``dv/unit/link``) connects an FI-build link and a
PE-build link through a PCS model with a latency of 16 cycles by default. The
model can corrupt a cell beat or a control beat, drop a cell beat, drop lock,
stop all beats, or replace the stream with beats that the test builds. The FI
side writes cells like the FI spray, starting at its phase slot with beats
three data slots later, and the PE side writes whenever the link is ready.
Cells are checked against a table-driven CRC in the testbench. Each test is
chosen by ``+test``.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``train``, ``train_check``
     - Both links UP, peer identity, control beat rules over 30 frames
   * - ``wrong_peer``
     - A wrong expected node holds the PE side in TRAINING, fixing it trains
   * - ``hello``
     - HELLO counting and reset, five cycles from the second HELLO to UP
   * - ``cells``
     - Four cells per frame each way, data, straddling cells, events (also
       with gaps and latencies of 3 and 40)
   * - ``crc``
     - A bad cell beat, a bad header and a bad control beat each drop only
       their own cell or beat and count once
   * - ``entries``
     - Three entries per frame under full cell load, extra control beats,
       link-local refresh times
   * - ``framing``
     - Control beat inside a cell, cuts by a second control beat, a sop, an
       idle cycle and loss of lock, orphan runs
   * - ``overflow``
     - A burst of 24 entries into the received queue, drops counted
   * - ``down_lock``, ``down_disable``, ``down_silence``, ``down_crc``,
       ``down_cut``
     - Exact reaction time of each cause, the DOWN hold, retraining, no loss
       after recovery
   * - ``reset``
     - Reset of the PE side in mid-traffic, loss only around the reset

The entry hub testbench (``dv/unit/fi_entry``) runs at 4 planes and 4 FIs
and at 8 planes and 64 FIs. It checks routing by type and destination with an
exact drop model, fairness of the plane merge under saturation, the plane
rotation, alternation of the two sources, drops for want of a plane, holding
under backpressure, and a reset in mid-traffic.

Deliberate test bugs were applied to copies of the RTL, outside the
repository, to see that the tests fail. These are test bugs, not product
changes.

.. list-table:: Deliberate test bugs
   :header-rows: 1

   * - Bug
     - Test that failed
   * - No CRC put into beat 0
     - ``cells``
   * - A second control beat inside a cell does not cut it
     - ``framing``
   * - UP after one passing HELLO
     - ``hello`` (``train`` still passes)
   * - Silence limit of 47 cycles
     - ``down_silence``
   * - Held cells kept when leaving UP
     - ``down_lock``, ``down_disable`` (by ``ats_link_tx_chk``)
   * - DOWN hold one cycle short
     - ``down_lock`` (by ``ats_link_chk``)
   * - Received queue takes nine entries
     - ``overflow`` (by ``ats_link_rx_control_chk``)
   * - Cells started one slot off the phase
     - ``cells``
   * - Entry hub drops an entry whose planes are busy
     - ``fi_entry``

Limits
------

These are known and not built:

* ``cfg.refresh_interval`` is not used. The link-local entries follow a fixed
  rotation that resends each of them within four control slots, and changed
  entries are not sent ahead of the rotation.
* The ``crc_error`` and ``entry_dropped`` pulse spreaders saturate at 15 and
  255 waiting pulses, so a longer burst of errors or drops is undercounted.
* A link that leaves UP may still put the two beats already planned on the
  wire, so a cell can be cut after its first beats. The peer drops it as a
  cut cell and counts an error.
* The CRC error window is a window that opens at an error, not a sliding one.
* ``rx_local`` keeps the values of a peer that has gone away until new
  entries arrive.
