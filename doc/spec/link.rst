Plane link behaviour
====================

This chapter completes the plane link rules of the interface specification
with what you see at a link's PCS ports from cycle to cycle. The same link is
used in the FI (one per plane) and in the PE (one per link). Cycle numbers
below are cycles of ``clk``, and a beat "arrives in cycle t" when it is
present at the PCS receive port in cycle t.

Transmission
------------

A link transmits while it is enabled and its PCS is locked, in every link
state. It then sends a control beat in every control slot. A link that is
disabled or unlocked sends nothing. The beat on the transmit port in cycle t
follows the enable and the link state of cycle t - 2 and the lock of cycle
t - 3, so a link that is disabled may still send the two beats already on
their way.

Cell beats and extra control beats are sent only while the link is UP. The
link holds no cell. It passes the producer's beats to the wire through an
elastic buffer of four beats, and a cell beat is never changed on its way.

``tx_cell_ready`` is high, while the link is UP, in the data slot three data
slots before each data slot of the link's phase, and low in every other cycle.
A producer starts a cell only in a cycle in which ``tx_cell_ready`` is high, by
giving beat 0 with ``sop`` set in that cycle. It then gives beats 1 to 7, with
``eop`` on beat 7, in the cycles that follow. It may leave out a control-slot
cycle (``frame.control_slot``) and must leave out no other cycle. A producer
that starts a cell at every such cycle keeps the link at four cells per frame.

Beat 0 of a cell given in cycle t goes on the wire in the phase slot three
data slots later, that is in cycle t + 3, or t + 4 when the control slot falls
in between. The other beats follow in consecutive data slots, so a cell never
has an idle cycle inside it and holds at most one control beat (it straddles
the control slot). A producer that keeps the rule never makes a beat wait in
the elastic buffer for more than two cycles, and the buffer then holds at most
two beats.

In a data slot without a cell beat, an UP link sends an extra control beat
when it holds at least one addressed entry and no cell beat waits in its
elastic buffer, and nothing otherwise.

A producer that breaks the rule loses cells, not the link:

* a beat 0 given while ``tx_cell_ready`` is low is dropped with the rest of
  its cell,
* a cell whose next beat has not arrived when it is due ends on the wire after
  the beats already sent, its later beats are dropped, and the far end
  receives it as a cut cell,
* a beat that would overfill the elastic buffer is dropped with the rest of its
  cell.

Addressed entries are taken into a four-entry queue while ``tx_entry_ready``
is high, which is whenever fewer than four are held. While the link is not UP,
entries are accepted and discarded, and a producer may withdraw an entry that
it offered when the link left UP.

When a link leaves UP, the beats in the elastic buffer are dropped, a cell
being sent is cut off after the beats already on their way, the rest of a cell
that the producer is still giving is dropped, and the queued addressed entries
are dropped.

Control beat contents
---------------------

Every control beat starts with the addressed entries it carries, oldest first,
in positions 0 upward. A control-slot beat carries at most three of them
while a link-local entry is due (urgent or changed, below) and at most four
otherwise, and an extra control beat at most four. The positions after them
carry the link-local entries that are due, in the order given below, and the
positions left over are empty (type 0).

.. list-table::
   :header-rows: 1

   * - Build
     - Link-local entries
   * - FI (``cfg.is_pe`` = 0)
     - HELLO, PAUSE
   * - PE (``cfg.is_pe`` = 1)
     - HELLO, REACH with bit 32 = 0, REACH with bit 32 = 1, ALLOW

An entry has changed when its part of ``tx_local`` has changed since it was
last placed in a beat, or, for the HELLO, when the link state has changed. The
part of PAUSE is ``paused``, ``mcast_wanted`` and ``mcast_sent``. An
entry is urgent once ``REFRESH - 33 * n`` cycles have passed since it was last
placed in a beat, where ``n`` is the number of link-local entries of the build
(2 in an FI, 4 in a PE) and a ``REFRESH`` of 0 counts as 65,536. When that
difference is zero or less, every entry is always urgent. Urgent entries are
placed first and changed entries after them, each group in a rotating order
that starts after the entry last placed. Entries that are neither urgent nor
changed are not sent. The HELLO is also urgent while the last HELLO received
shows the far end not UP, so a far end that trains again gets a HELLO in every
control slot. In an FI, PAUSE is also urgent while any bit of ``paused`` is
set, and for its next three sends after ``paused`` changes. While the link is
not UP, every entry of the build goes into every control beat.

While a link is UP and transmitting, every control-slot beat has a free
position while a link-local entry is due. Each link-local entry is therefore
sent again at most ``REFRESH`` cycles after its last send, or at most
``33 * n`` cycles after it (66 in an FI, 132 in a PE) when ``REFRESH`` is
shorter than that.

An FI therefore carries its pause state in every control-slot beat while a
class is paused and in the three after a change. A change of ``paused`` goes
out in the next control slot, and when that beat is lost, in the one after
it: the PE's ``rx_local.paused`` shows the change at most two frames (66
cycles) plus the link's delays after the change, against a refresh interval
when the entry were sent only as changed. The unit test ``link_pause_beat``
loses that beat twelve times and measures the arrival: at most 74 cycles at a
PCS latency of 5 cycles, against 66 plus the latency plus 12 for the
transmitter and receiver pipelines. A change goes out ahead of the entries that are only
waiting for their refresh. While both ends are
UP, and counted from the cycle after ``tx_local`` or the state changes, the
changed entry is placed within
``33 * (3n - 1)`` cycles (165 in an FI, 363 in a PE), or within the resend
bound above when that is shorter. The order is registered, so a control beat
that directly follows another one may repeat the link-local entries of the
first.

A HELLO carries the link's state in the cycle the beat was built and its
``PE``, node, plane and link fields from the link configuration. PAUSE, REACH
and ALLOW carry the values of ``tx_local`` at most three cycles old.

Reception
---------

The receiver frames beats by ``valid``, ``control`` and ``sop`` while its PCS
is locked and ignores the port while it is not. A cell starts with a beat that
has ``sop`` set and ``control`` clear, and its next seven cell beats must
follow on consecutive cycles, except that one control beat may come between
two of them.

Cell beats are passed on as they arrive, and the link holds no cell. A cell
beat at the PCS port in cycle t is on ``rx_beat`` in cycle t + 3, with ``sop``
on beat 0 and ``eop`` on beat 7. A cell that holds a control beat has a gap of
one cycle at that point, and no delivered cell has another gap.
``rx_cell_good`` is valid with the ``eop`` beat. It is 1 when the cell's CRC
matched and the link still accepted traffic (see below) when the last beat
arrived. A consumer writes the beats as they arrive and keeps the cell only
when ``rx_cell_good`` is 1.

A cell is delivered when its beat 0 arrives while the link accepts traffic
and no filler run (below) is in progress. Every delivered cell has exactly
eight beats from ``sop`` to ``eop``. A cell is cut when one of these arrives
before its eighth beat:

* an idle cycle,
* a second control beat,
* a cell beat with ``sop`` set,
* loss of lock.

The link completes a delivered cell that is cut with filler beats. For a cause
that arrives in cycle t, the fillers are on ``rx_beat`` in the cycles from
t + 3 on, one per cycle, up to beat 7, which carries ``eop`` and
``rx_cell_good`` 0. Filler beats carry no defined data. A cell whose beat 0
arrives while fillers are being delivered is not delivered at all, which is
always the case for a cell whose ``sop`` cut the one before it. A cell that is
being delivered when the link stops accepting traffic is delivered with its
own beats and ``rx_cell_good`` 0.

Cell beats without ``sop`` that arrive outside a cell are dropped. After a
cut, the remaining beats of the cut cell are dropped until the next ``sop`` or
idle cycle. A control beat is processed whether or not it arrives inside a
cell.

Each of these counts as one error:

* a cell whose CRC is wrong, when its last beat arrives,
* a cut,
* a run of cell beats without ``sop`` outside a cell, counted at its first
  beat,
* a cell that was not delivered because fillers were being delivered, when its
  last beat arrives,
* a control beat whose CRC is wrong.

``events.crc_error`` pulses once for every error. When more than one error
falls in one cycle, the extra pulses follow in later cycles, and up to 15
waiting pulses are kept.

From a good control beat that arrives in cycle t, ``rx_local`` and ``peer``
show the new values in cycle t + 4, and its addressed entries can appear on
``rx_entry`` from cycle t + 5.

The link accepts traffic while it is UP, or TRAINING after at least one good
HELLO (see below) since it entered TRAINING. Cells whose beat 0 arrives at
other times and addressed entries of control beats that arrive at other times
are discarded without a count. Link-local entries are taken in every state.

Received entries
----------------

Entries of types 8 to 15 are addressed. Those of a good control beat enter an
eight-entry queue in position order, and the queue gives one entry per cycle
on ``rx_entry``. An entry that finds the queue full is dropped, and an entry
leaving the queue in the same cycle does not make room. ``events.entry_dropped``
pulses once for every dropped entry, in the cycles after the drop, and up to
255 waiting pulses are kept.

Link-local entries update ``rx_local`` and ``peer``. When a beat carries more
than one entry of a kind, the last one wins.

.. list-table::
   :header-rows: 1

   * - Entry
     - Effect
   * - HELLO
     - ``peer`` takes the PE flag, node, plane and link fields, and
       ``peer.valid`` is set until reset.
   * - PAUSE
     - ``rx_local.paused`` takes bits 7:0, ``rx_local.mcast_wanted`` bits
       21:8 and ``rx_local.mcast_sent`` bits 35:22.
   * - REACH
     - ``rx_local.reachable`` bits 31:0 or 63:32, by bit 32, take bits 31:0.
   * - ALLOW
     - ``rx_local.allow_total`` takes bits 13:0 as received.

Entry types 0, 5, 6 and 7 are ignored. ``rx_local.peer_up`` is set while the
last HELLO received shows UP. ``rx_local`` and ``peer`` keep their values when
the link goes DOWN, except ``allow_total``, ``mcast_wanted`` and
``mcast_sent``, which read zero from the cycle after the state shows DOWN until
the link leaves DOWN, because they belong to a link session.

Link state
----------

A link is DOWN after reset. It enters TRAINING from DOWN within two cycles of
being both enabled and locked, once it has been DOWN for at least 33 cycles.
The 33 cycles do not apply after reset.

In TRAINING, every good control beat that holds a HELLO is checked. The check
passes when the HELLO shows TRAINING or UP and, with ``CHECK_PEER`` set, its
node and plane fields equal the expected node and plane. The link enters UP
on the second passing HELLO in a row, and shows UP in cycle t + 5 when that
HELLO arrives in cycle t. A HELLO that fails the check starts the
count again. The count starts from zero at every entry to TRAINING, and a
HELLO that arrives while the link is DOWN is not counted.

A link leaves TRAINING or UP for DOWN on the first of these causes. The table
gives the first cycle in which ``state`` shows DOWN.

.. list-table::
   :header-rows: 1

   * - Cause
     - ``state`` is DOWN in
   * - ``cfg.enable`` low in cycle t
     - cycle t + 1
   * - ``pcs_link_lock`` low in cycle t
     - cycle t + 2
   * - no beat arrives in cycles t - 47 to t
     - cycle t + 2
   * - the error that reaches the limit is a bad or lost cell, or a bad
       control beat, whose last beat arrives in cycle t
     - cycle t + 4
   * - the error that reaches the limit is a cut or an orphan run, and the
       idle cycle or beat that makes it arrives in cycle t
     - cycle t + 3

A link therefore leaves UP at most four cycles after its cause, which leaves
the FI 60 cycles of its 64-cycle budget to remove the plane.

CRC errors are counted in a sliding window of ``CRC_ERR_WINDOW`` cycles (W),
and a window of 0 counts as 65,536 cycles. The count is kept in buckets of
``ceil(W/8)`` cycles, the open bucket and the eight before it. An error that
brings the count to ``CRC_ERR_LIMIT`` takes the link DOWN. So the link goes
DOWN whenever ``CRC_ERR_LIMIT`` errors fall within any W cycles, and never for
errors that span more than ``9 * ceil(W/8)`` cycles. Errors that span between
the two may or may not take it DOWN. An exact window would need the time of
each of the last ``CRC_ERR_LIMIT - 1`` errors, up to 254 times of 16 bits in
every link, where the buckets need nine counters. A limit of 0 turns the check
off. Errors that arrive while the link is DOWN are counted in
``events.crc_error`` but not in the window, which is empty when the link
leaves DOWN.

``events.went_up`` pulses in the first cycle of UP and ``events.went_down`` in
the first cycle of DOWN after UP. A link that falls back from TRAINING to
DOWN gives no pulse.

Events
------

.. list-table::
   :header-rows: 1

   * - Event
     - Pulses
   * - ``cell_sent``
     - With the last beat of every cell sent
   * - ``control_sent``
     - With every control beat sent
   * - ``cell_received``
     - With the ``eop`` beat of every delivered cell with ``rx_cell_good`` 1
   * - ``control_received``
     - Once for every good control beat, three cycles after it arrives
   * - ``crc_error``
     - Once for every error counted under Reception
   * - ``went_up``, ``went_down``
     - As given under Link state
   * - ``crc_limit``
     - In the first cycle of DOWN when the link left UP or TRAINING because
       its CRC error window reached ``CRC_ERR_LIMIT``
   * - ``entry_dropped``
     - Once for every received addressed entry dropped

FI entry spreading
------------------

An FI sends each addressed entry it owns on exactly one plane link, chosen in
rotation among the links that are UP and whose PE reaches the entry's
destination FI by its last REACH entries. An entry for which no such link
exists, or whose destination is at or above ``NUM_FI``, is dropped, since its
owner sends it again within ``REFRESH`` cycles. While both wait, grant
entries take every third turn and request, status and discard entries the
other two, because the VOQ scheduler owns two refreshed entries per flow and
the credit scheduler one.

An FI takes from its plane links the grant entries addressed to itself for its
VOQ scheduler, the request, status and unicast discard entries addressed to
itself for its credit scheduler, and the multicast discard entries addressed
to itself for its egress. Entries addressed to another FI, and link-local or
unknown types, are dropped.

Over all planes together, the FI takes one GRANT entry, one REQUEST, STATUS or
unicast DISCARD entry and one multicast DISCARD entry per cycle. Each plane
holds its entries of the first two kinds in a four-entry queue for each, and
its multicast DISCARD entries in a two-entry queue. An entry that finds its
queue full is dropped, also when an entry leaves the queue in the same cycle,
and is counted in link field 6, ``ENTRY_DROP`` and error bit 3.

Refresh budget
^^^^^^^^^^^^^^

With every data slot carrying a cell, addressed entries travel only in the
control slots. Each FI then owns 24 refreshed entries per peer FI (a REQUEST
and a STATUS per VOQ, and a GRANT per flow), 1,536 at 64 FIs. Its eight plane
links carry four addressed entries in every control beat that has no
link-local entry due, close to 96 in 99 cycles. The VOQ scheduler gets two
thirds of them, 64 in 99 cycles, and the credit scheduler one third, 32.

At the reset ``REFRESH`` of 4,096 a pass of either sweep lasts 3,584 cycles.
In that time the VOQ scheduler's sweep sends 1,024 entries of the 2,317 that
the hub takes from it, and the credit scheduler's sweep 512 of 1,158. The rest
is left to changed entries, more than half of the control slots. A sweep that
lags its pace takes every entry of its share, so it keeps its pace as long as
``REFRESH`` is at least ``8 / 7 * 33 / 32 * 24 * NUM_FI`` cycles, about 1,810
at 64 FIs.

The unit tests measure the resend time at 64 FIs and the reset ``REFRESH``,
with every VOQ and every flow in use, changes arriving throughout (a new
segment on a random VOQ at 94 % of the data slots, or one changing flow per
source), and the hub taking each scheduler's share of four (or three)
addressed entries per control beat on eight links. Each figure is the larger
of the two simulators.

.. list-table:: Resend time at 64 FIs (``make test``)
   :header-rows: 1

   * - Test
     - Entries per control beat
     - Longest time between two sends of one entry
     - Longest wait of a changed entry
   * - ``fi_voq_sched_refresh_full``
     - 4
     - 3,588 cycles
     - 212 cycles
   * - ``fi_voq_sched_refresh_full_three``
     - 3
     - 3,602 cycles
     - 2,758 cycles
   * - ``fi_credit_refresh_full_4096``
     - 4
     - 3,595 cycles
     - 151 cycles
   * - ``fi_credit_refresh_full_4096_three``
     - 3
     - 3,622 cycles
     - 123 cycles

Link-local entries use the same interval. Each is due once per interval unless
it changes, so at the reset value they take a position in about one control
beat in 60 at an FI and one in 30 at a PE.
