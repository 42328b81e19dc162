Plane link and FI entry hub design
==================================

The plane link (``ats_link``) sits between a PCS and the core of either chip.
It holds no cell. Its transmitter passes the producer's beats through a
four-beat elastic buffer to the wire, and builds control beats from a few
addressed entries and the link-local entries that are due. Its receiver frames
the incoming beats, passes cell beats on as they arrive, checks the CRC of
cells and control beats with one XOR tree, and reports the cell result with
the last beat. A small state machine runs DOWN, TRAINING and UP. The FI entry
hub (``ats_fi_entry_rx`` and ``ats_fi_entry_tx``) connects the addressed
entries of all plane links to the two schedulers of the FI.

The behaviour at the ports is specified in the plane link chapter of the
specification. This note covers how it is built.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``ats_link``
     - The parts below and the error pulse spreader. ``rtl/link/link.f``
       lists the files.
   * - ``ats_link_tx``
     - Cell intake, the elastic buffer, the addressed entry queue, the beat
       planner and the beat builder
   * - ``ats_link_tx_local``
     - Link-local entries: change flags, refresh ages and their order
   * - ``ats_link_rx``
     - Input register, framing, the shared CRC tree, delivery and the filler
       run
   * - ``ats_link_rx_control``
     - Decode of good control beats, ``rx_local`` and ``peer``, the
       eight-entry received queue and the drop pulse spreader
   * - ``ats_link_state``
     - Link state, silence counter, CRC error buckets, HELLO count and the
       DOWN hold
   * - ``ats_fi_entry_rx``
     - Per-plane sorting, two four-entry FIFOs and a two-entry cut FIFO per
       plane, and three round-robin merges
   * - ``ats_fi_entry_tx``
     - Two input FIFOs, the source arbiter (two turns to one) and one route
       stage with a round-robin plane choice

Transmitter
-----------

``tx_cell_ready`` is decoded from the frame timer and the state, so it is
known ahead and a producer with a read latency (the FI spray) can plan for it.
The intake takes a beat 0 only in a ready cycle and then the next seven beats,
and writes each into the elastic buffer straight from the port. The buffer
has four entries of a beat and its ``sop`` flag.

The planner (stage P) decides in cycle t - 2 what the wire carries in cycle
t. It computes the slot index of cycle t from the frame cycle, and chooses a
control beat in the control slot, the next beat of the cell being sent, a beat
0 at the head of the buffer in a phase slot, an extra control beat when
entries wait and the buffer is empty, or nothing. A beat given in cycle c is
at the head in cycle c + 1 and can be planned then, for the wire in cycle
c + 3. That is why ready leads the phase slot by three data slots. A beat
waits longer only when the wire's control slot comes before the producer's,
by one cycle, so an obedient producer never has more than two beats in the
buffer. The planner pops the beat and keeps only its index. The builder
(stage F) in cycle t - 1 reads the beat from the buffer by that index, or
packs the four entries and computes the control beat CRC. The result is
registered onto the wire. A popped entry cannot be overwritten before the
builder reads it, because the intake writes only into a free entry.

For a control beat the planner takes addressed entries from the head of the
queue and fills the rest from the registered order of link-local entries. The
queue holds four entries in a ring, so a control beat can take up to four in
one cycle while one new entry enters.

``ats_link_tx_local`` keeps, for each link-local entry, a change flag and its
age since it was last placed. An entry turns urgent at ``REFRESH - 33 * n``
cycles. The margin covers ``n`` control slots, and every control slot keeps
one free position while an entry is due, so a rotating order among urgent
entries sends each one before its interval ends. A control slot with no
link-local entry due carries four addressed entries. The order (urgent, then changed, each from a rotating
pointer, or all entries while not UP) is registered, which keeps the
compaction out of the planner's path. A control beat right after another can
therefore repeat the first one's link-local entries. Urgent and changed
entries each have their own rotating pointer, so urgent sends never push a
changed entry back in its round. A changed entry then waits for at most
``n - 1`` urgent and ``n - 1`` changed entries, one control slot each, while
``REFRESH`` leaves room for that, and for its own refresh otherwise. The HELLO also stays
urgent while the last HELLO received shows the far end not UP, so a peer that
trains again gets a HELLO in every control slot. In an FI, PAUSE stays urgent
while any class is paused and for three sends after the pause state changes
(a two-bit counter), so every control slot carries it and a lost beat costs
one frame. It takes one of the four positions while a class is paused, which
leaves three for addressed entries in those control slots.

The PAUSE entry of an FI also carries the multicast wanted and sent counts of
the link session, and a change of either counts as a change of the entry.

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
       compare at beat 7 or for a control beat, delivery or filler choice,
       output register
   * - R4
     - Control beat decode, link-local updates, entry queue push

The delivery logic follows the output cell. It opens a cell on a delivered
beat 0, passes its later beats, and when framing reports a cut of that cell it
starts a filler run in the same cycle, one filler per cycle up to beat 7. A
beat 0 that arrives during a filler run marks its cell lost. That cell is
counted as an error at its last beat, because the output has no room for it
and the link keeps no store to delay it.

Error counts reach the state machine as a two-bit number per cycle, one for a
framing error from R2 and one for a CRC or lost-cell error from R3. The
``crc_error`` event spreads them into one pulse per error through a
saturating counter.

State machine
-------------

``ats_link_state`` takes the registered lock, a beat-seen flag from R1, the
error count and the HELLO of the last good control beat. The silence counter
counts cycles without a beat while the link is not DOWN. The CRC window is a
shift register of nine bucket counts and their running sum. The open bucket
takes the errors of ``ceil(W/8)`` cycles, then the buckets shift and the
oldest count leaves the sum. The trip compares the sum plus the errors of the
cycle with the limit, so its timing is the same as that of a plain counter.
The bucket length is registered from the configuration. All causes of DOWN act
on the state register in the same cycle, which gives the reaction times in
the specification.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Per cycle, worst case
   * - Transmit elastic buffer
     - 4 x 257 bits, flops
     - One beat written, one beat read
   * - Transmit entry queue
     - 4 x 56 bits, flops
     - One entry in, up to four out
   * - Received entry queue
     - 8 x 56 bits, flops
     - Up to four entries in, one out
   * - CRC error buckets
     - 9 x 9 bits, flops
     - One update
   * - Entry hub FIFOs
     - 2 x ``NUM_PLANES`` x 4 x 56 bits and 2 x 2 x 56 bits, flops
     - One entry in and one out each

No array is larger than 4,096 bits, so none uses a RAM wrapper. In
``make synth`` with ``syn/synth_link.f`` the link has 17,836 cells, 3,818
flops and 2,736 um2, and meets 450 MHz with 143 ps of slack. The version with
two cell stores in each direction had 43,306 cells and 11,066 flops. The
method is in the Timing closure note.

FI entry hub
------------

``ats_fi_entry_rx`` sorts each plane's received entry by its destination and
type into a grant FIFO or a credit FIFO of that plane, and counts other
entries as foreign. A full FIFO drops the entry and counts it. Two
``ats_arb_rr`` arbiters pick one grant and one credit entry per cycle from
the FIFO heads, and the picks are registered and go straight to the two
schedulers. An entry whose FIFO is empty is a head in its arrival cycle, and
it is stored only when its arbiter passes it over. The session filter is
applied to every head beside the arbiters, from the session state of that
cycle, so an entry that meets no other reaches its scheduler in the cycle
after it leaves the link.

``ats_fi_entry_tx`` takes the two schedulers' entries through two-entry FIFOs,
so their ready signals are flops. An entry whose FIFO is empty is offered to
the route stage in its arrival cycle. When both have an entry, the source arbiter
gives the VOQ scheduler two turns and the credit scheduler the third, counted
by a two-bit run of scheduler turns. The route stage holds one entry, finds the planes that are UP and
reach its destination, and offers it to the round-robin arbiter over those
that are also ready. Because a plane is only chosen when its link is ready, a
valid on ``tx_entry`` is always taken in the same cycle. An entry with no
eligible plane is dropped and counted. One with eligible planes that are all
busy waits.

Multicast cuts from the spray take a third path through both halves of the
hub. ``ats_fi_entry_tx`` queues them in a flop FIFO of ``NUM_PLANES`` entries
and expands the oldest into one DISCARD entry per FI, walking the FI number one
per cycle and skipping FIs without an UP session or an UP plane that reaches
them (a registered vector). Expanded entries enter the route stage after
session entries and ahead of the two schedulers. ``ats_fi_entry_rx`` sorts a
DISCARD entry with payload bit 33 set into a cut FIFO per plane, merges them
with a third round-robin arbiter, passes a cut only from a peer whose session
is UP, and gives it to the egress as ``mcast_cut_t``.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Checker
     - Properties
   * - ``ats_link_chk``
     - The producer rule (beat 0 only while ready, the next seven on the
       following cycles with only the control slot left out, sop and eop in
       place), ``tx_entry`` handshake, known wire flags, control beats carry
       sop, a control beat in every control slot while on, silence while off,
       cells start only in phase slots, cell beats only when the state two
       cycles before was UP, extra control beats only when UP, delivered cells
       have at most one gap, ``rx_cell_good`` known at eop,
       ``cell_received`` matches the good cells, UP only from TRAINING, DOWN
       held one frame, not UP without lock and enable, ``went_up`` and
       ``went_down`` match the state
   * - ``ats_link_tx_chk``
     - Elastic buffer at most two beats and no cell ended early with an
       obedient producer, no write into a full buffer, cells start only from a
       beat 0 on a phase slot, ready only when UP, nothing held after leaving
       UP, entry queue bounds
   * - ``ats_link_rx_chk``
     - No filler and received beat together, fillers only for an open cell,
       received beats in order, a new cell only after the last one ended,
       filler runs end within seven beats
   * - ``ats_link_rx_control_chk``
     - Queue bound, kept entries fit, drops only when full, kept plus dropped
       equals offered, one entry out per cycle while held
   * - ``ats_fi_entry_rx_chk``
     - Outputs carry only this FI's entries of the right types, drop events
       only for real entries and never twice
   * - ``ats_fi_entry_tx_chk``
     - Source handshakes, at most one plane per entry, and that plane is
       ready, UP and reaches the destination

The producer rule assertion is turned into a count by the plusarg
``+link_producer_test``, which only the ``link_producer`` test gives. That
test breaks the rule on purpose and compares the count with its own.

Tests
-----

The link testbench (``dv/unit/link``) connects an FI-build link and a
PE-build link through a PCS model with a latency of 16 cycles by default. The
model can corrupt a cell beat or a control beat, drop a cell beat, drop lock,
stop all beats, or replace the stream with beats that the test builds. Both
producers give beat 0 with ``tx_cell_ready``. The FI side leaves out every
control slot inside a cell, as the FI datapath does, and the PE side leaves it
out at random. Cells carry their CRC from the producer and are checked
against a table-driven CRC in the testbench. A wire model checks that every
cell beat reaches the wire unchanged and that beat 0 leaves in the cycle the
specification gives. A receive model gives, for injected streams, every beat
that ``rx_beat`` must show, with its cycle, flags, data and good bit, and the
errors that must be counted. Each test is chosen by ``+test``.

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
     - Four cells per frame each way, pass-through data and timing on the
       wire, straddling cells, events (also with gaps and extra control beats,
       latencies of 3 and 40, and in ``cells_phase`` phases whose ready cycle
       comes before the control slot and whose phase slot after it)
   * - ``crc``
     - A bad cell beat, a bad header and a bad control beat each spoil only
       their own cell or beat and count once
   * - ``stream``
     - 32 injected cells back to back, a bad beat in every position, cells
       around a control beat good and bad, each beat checked by the receive
       model
   * - ``framing``
     - Cuts by a second control beat, a sop (and the lost cell after it), an
       idle cycle and loss of lock, a link disabled in mid-cell, orphan runs,
       each checked by the receive model
   * - ``producer``
     - A cell started without ready, a cell that stops early and one with eop
       on beat 6: the checker counts three breaks, the far end gets two cut
       cells, and good traffic then flows without loss
   * - ``entries``, ``entries_phase``
     - Three entries per frame under full cell load, extra control beats,
       changes of the link-local state within the bound of the specification
   * - ``pause_beat``
     - A pause change whose first control beat is lost arrives within two
       frames plus the link's delays, PAUSE is in every control-slot beat
       while a class is paused, and the multicast counts arrive, read zero
       while the PE link is DOWN and come back after it retrains
   * - ``refresh``, ``refresh_short``, ``refresh_idle``
     - Longest gap between two sends of each link-local entry against the
       bound of the specification, at ``REFRESH`` of 300 and 40 under full
       load and 500 without load, and the arrival time of changes
   * - ``local_count``
     - Sends of each link-local entry over 20 intervals at ``REFRESH`` of 600,
       with ``tx_local`` held and extra control beats in idle data slots: no
       entry goes out again before it is urgent, except in the beat right
       after one that held it, and some entries go in extra beats
   * - ``window``
     - Three errors in 151 cycles after one 350 cycles before them, two
       errors 399 cycles apart in a window of 400, errors 451 cycles apart,
       a window of 8, limit 0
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
under backpressure, multicast cuts named to every FI with a session and a
plane (and dropped when the cut queue is full), and a reset in mid-traffic.

Deliberate test bugs were applied to copies of the RTL, outside the
repository, and run in the simulator to see that the tests fail. These are
test bugs, not product changes.

.. list-table:: Deliberate test bugs
   :header-rows: 1

   * - Bug
     - Test that failed
   * - A cut does not start the filler run
     - ``framing``
   * - A cell lost behind fillers is not counted
     - ``framing``
   * - ``rx_cell_good`` ignores that the link stopped accepting
     - ``framing``
   * - Filler eop on beat 6
     - ``framing``
   * - Ready two data slots ahead instead of three
     - ``cells`` (by ``ats_link_tx_chk``)
   * - Extra control beat while a beat 0 waits
     - ``cells_phase``, ``entries_phase``
   * - Refresh margin of one frame
     - ``refresh``
   * - Changed entries never sent ahead of their refresh
     - ``refresh``, ``entries``
   * - Seven buckets leave the sum instead of nine
     - ``window``
   * - HELLO not urgent while the far end trains
     - ``wrong_peer``
   * - A beat 0 taken without ready
     - ``producer``

Limits
------

These are known and not built:

* The ``crc_error`` and ``entry_dropped`` pulse spreaders saturate at 15 and
  255 waiting pulses, so a longer burst of errors or drops is undercounted.
* A link that leaves UP may still put the two beats already planned on the
  wire, so a cell can be cut after its first beats. The peer completes it with
  fillers and counts an error.
* The CRC error window counts in buckets, so errors that span between W and
  ``9 * ceil(W/8)`` cycles may also take a link DOWN.
* A cell whose sop cuts the cell before it is lost, because the fillers of the
  cut cell hold the output.
* ``rx_local`` keeps the values of a peer that has gone away until new
  entries arrive, except the multicast counts, which read zero while the link
  is DOWN. ``rx_local.peer_up`` follows the last HELLO, so it can show UP
  until the peer's next HELLO after the peer has gone.
