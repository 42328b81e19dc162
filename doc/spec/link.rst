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

Cell beats and extra control beats are sent only while the link is UP. A cell
is sent once all eight of its beats are held by the link, starting in the
first data slot of its phase at least three cycles after its last beat was
written. Its beats then take consecutive data slots and pause for the control
slot, so a cell never has an idle cycle inside it and holds at most one control
beat. In a data slot without a cell beat, an UP link sends an extra control
beat when it holds at least one addressed entry, and nothing otherwise.

The link holds up to two cells. ``tx_cell_ready`` is high while the link is UP
and at most one of the two places is taken, counting a cell that is being
written. Once high, it stays high until a cell is started or the link leaves
UP. It rises in the cycle before the first beat of a held cell is sent. A
producer that checks ``tx_cell_ready`` in each data slot of the link's phase,
starts a cell when it is high, and writes beat ``b`` in the data slot
``BM_READ_LATENCY + b`` slots later (3 + ``b``, as the FI does) keeps the link
at four cells per frame.

Addressed entries are taken into a four-entry queue while
``tx_entry_ready`` is high, which is whenever fewer than four are held. While
the link is not UP, entries are accepted and discarded.

When a link leaves UP, the cells it holds are dropped, a cell being sent is
cut off after the beats already on their way, a cell still being written is
dropped when its last beat arrives, and the queued addressed entries are
dropped.

Control beat contents
---------------------

Every control beat starts with the addressed entries it carries, oldest first,
in positions 0 upward. A control-slot beat carries at most three of them and
an extra control beat at most four. The positions after them carry link-local
entries, and the positions left over are empty (type 0).

The link-local entries are taken from a fixed list, starting at a rotation
pointer and going round the list, each at most once per beat:

.. list-table::
   :header-rows: 1

   * - Build
     - List, in order
   * - FI (``cfg.is_pe`` = 0)
     - HELLO, PAUSE
   * - PE (``cfg.is_pe`` = 1)
     - HELLO, REACH with bit 32 = 0, REACH with bit 32 = 1, ALLOW

The rotation pointer starts at HELLO after reset and moves to the next entry
of the list at every control slot in which the link transmits. Every
control-slot beat therefore carries at least one link-local entry, and each
link-local entry is sent at least once every two control slots in the FI and
every four in the PE (132 cycles), whatever the addressed load. This meets a
``REFRESH`` interval of 132 cycles or more, and ``REFRESH`` does not change
it. While a link is not UP it sends no addressed entries, so each of its
control beats carries the whole list.

A HELLO carries the link's state in the cycle the beat was built and its
``PE``, node, plane and link fields from the link configuration. PAUSE, REACH
and ALLOW carry the values of ``tx_local`` at most three cycles old.

Reception
---------

The receiver frames beats by ``valid``, ``control`` and ``sop`` while its PCS
is locked and ignores the port while it is not. A cell starts with a beat that
has ``sop`` set and ``control`` clear, and its next seven cell beats must
follow on consecutive cycles, except that one control beat may come between
two of them. The cell is cut, dropped and counted as one error when any of
these arrives before its eighth beat:

* an idle cycle,
* a second control beat,
* a cell beat with ``sop`` set, which then starts a new cell,
* loss of lock.

Cell beats without ``sop`` that arrive outside a cell are dropped, and a run of
them counts as one error. After a cut, the remaining beats of the cut cell are
dropped without a further count until the next ``sop`` or idle cycle. A
control beat is processed whether or not it arrives inside a cell.

A cell whose CRC is wrong counts as one error, and so does a control beat
whose CRC is wrong. ``events.crc_error`` pulses once for every error. When
more than one error falls in one cycle, the extra pulses follow in later
cycles, and up to 15 waiting pulses are kept.

A good cell whose last beat arrives in cycle t is delivered on ``rx_beat`` in
cycles t + 4 to t + 11, and ``events.cell_received`` pulses in cycle t + 3.
From a good control beat that arrives in cycle t, ``rx_local`` and ``peer``
show the new values in cycle t + 4, and its addressed entries can appear on
``rx_entry`` from cycle t + 5.

Good cells and addressed entries are delivered only while the link accepts
traffic, that is while it is UP, or TRAINING after at least one good HELLO
(see below) since it entered TRAINING. At other times they are discarded
without a count. Link-local entries are taken in every state.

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
     - ``rx_local.paused`` takes bits 7:0.
   * - REACH
     - ``rx_local.reachable`` bits 31:0 or 63:32, by bit 32, take bits 31:0.
   * - ALLOW
     - ``rx_local.allow_total`` takes bits 13:0 as received.

Entry types 0, 5, 6 and 7 are ignored. ``rx_local`` and ``peer`` keep their
values when the link goes DOWN.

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
   * - the error that reaches the limit is a cell or control beat CRC error,
       and that beat arrives in cycle t
     - cycle t + 4
   * - the error that reaches the limit is a cut or an orphan run, and the
       idle cycle or beat that makes it arrives in cycle t
     - cycle t + 3

A link therefore leaves UP at most four cycles after its cause, which leaves
the FI 60 cycles of its 64-cycle budget to remove the plane.

CRC errors are counted in windows. A window opens at an error when none is
open and covers ``CRC_ERR_WINDOW`` cycles from that one, and a window of 0
counts as 65,536 cycles. The link goes DOWN when the errors of the open
window, the opening one included, reach ``CRC_ERR_LIMIT``. A limit of 0 turns
the check off. Errors that arrive while the link is DOWN are counted in
``events.crc_error`` but open no window.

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
     - Once for every cell delivered, the cycle before its first beat
   * - ``control_received``
     - Once for every good control beat, three cycles after it arrives
   * - ``crc_error``
     - Once for every error counted under Reception
   * - ``went_up``, ``went_down``
     - As given under Link state
   * - ``entry_dropped``
     - Once for every received addressed entry dropped

FI entry spreading
------------------

An FI sends each addressed entry it owns on exactly one plane link, chosen in
rotation among the links that are UP and whose PE reaches the entry's
destination FI by its last REACH entries. An entry for which no such link
exists, or whose destination is at or above ``NUM_FI``, is dropped, since its
owner sends it again within ``REFRESH`` cycles. Request, status and discard
entries and grant entries take turns.

An FI takes from its plane links the grant entries addressed to itself for its
VOQ scheduler and the request, status and discard entries addressed to itself
for its credit scheduler. Entries addressed to another FI, and link-local or
unknown types, are dropped.
