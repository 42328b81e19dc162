FI sessions
===========

``ats_fi_session`` keeps the session of the FI with every peer FI, including
itself. It decides when each session is QUIET, SYNC or UP, sends the session
entries, tells the entry hub and the egress which peers are open, starts the
flushes of the credit scheduler, the VOQ scheduler and the egress, and holds
the plane links DOWN after reset. The rules it follows are in the credit
protocol chapter of the specification, under Sessions and Flush.

Per-peer state
--------------

Every peer has a few flops. There is no RAM, because 64 peers need under a
thousand flops.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits per peer
     - Meaning
   * - ``state_q``
     - 2
     - QUIET, SYNC or UP
   * - ``got_sync_q``
     - 1
     - A session entry of the peer was received in this SYNC phase, so the
       entries sent carry ``ACK``
   * - ``settled_q``
     - 1
     - The settle time of an UP session has passed
   * - ``due_q``
     - 1
     - A session entry is owed to the peer, in SYNC its own entry and in UP
       an answer
   * - ``flush_pending_q``
     - 1
     - The session was flushed and not every unit has taken the flush yet
   * - ``timer_q``
     - 5
     - Ticks of the quiet time in QUIET, of the settle time in UP
   * - ``reclaim_q``
     - 5
     - Ticks for which the peer has been unreachable while UP

A tick comes every ``QUIET_TIME`` / 16 + 1 cycles from one free-running
counter, so each peer needs only 5-bit timers. QUIET ends on the 17th tick,
the settle time on the 9th and the reclaim on the 17th, so none of them ends
before its length in cycles. The reachability of each peer is the OR over the
planes of the link being UP and the REACH bit of the peer, registered once.

Entries from the hub arrive registered: at most one session entry (source,
``ACK`` and whether it is an answer) and at most two notes of other entries (one from the grant path and
one from the credit path) per cycle. Each peer compares the sources with its
own number, so every transition is one cycle.

Flushes
-------

A flush sets ``flush_pending_q`` and moves the peer to QUIET in the same
cycle, which closes the peer's bit of ``session_open``. A sequencer scans the
pending bits one peer per cycle and serves one peer at a time. It raises the
flush of the egress and of the VOQ scheduler together, and raises the flush of
the credit scheduler only after the egress has taken its own. When all three
have been taken it clears the pending bit, and the quiet timer starts. A reset
needs no flush, because every unit clears its own state.

Session entries
---------------

A second scanner visits one peer per cycle and loads a session entry for a
peer that is owed one and is not QUIET. It stops while the loaded entry waits
for the hub. The entry carries ``ACK`` when the peer is UP or ``got_sync_q``
is set, and ``UP`` when the peer is UP. A refresh counter of ``REFRESH``
cycles marks every SYNC peer as owed.

An UP peer is owed an entry only as an answer. A session entry with ``ACK``
and without ``UP`` sets ``due_q`` of an UP peer, and of a SYNC peer that it
brings UP. Any other way into UP clears ``due_q``, so a refresh that was owed
in SYNC is not sent as an answer. An answer is only ever sent in reply to an
entry, so two UP sessions exchange none.

Quiet drops
-----------

The top hands the unit beat 0 of every data cell on each plane with its
source, and the last beat of every cell with the link's check. The unit keeps
each plane's source until that last beat, and raises ``quiet_drop`` for a
cell whose check passed and whose source is not UP. A corrupted header names
any source, so nothing is counted at beat 0. The egress drops the same cells
at its own last beat and raises the same error bit for those it would
otherwise take.

Entry hub
---------

``ats_fi_entry_rx`` has one more stage after its merge. A session entry goes
to ``ats_fi_session`` only, with its ``ACK`` and ``UP`` flags. Any other addressed entry goes to its scheduler
only if the session of its source is UP, and is otherwise dropped with a
pulse of ``event_session_drop``. An entry that carries ``SYNC`` or ``ACK`` but
is not a session entry is dropped the same way. Every entry without flags is
also noted to ``ats_fi_session``, for the second way from SYNC to UP.

``ats_fi_entry_tx`` takes the session entries through a third input FIFO, ahead
of the two schedulers. It drops an entry of a scheduler whose destination has
no UP session, without counting it as an entry without a plane.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``node_id``, ``quiet_time``, ``refresh_interval``
     - in
     - Configuration
   * - ``link_state``, ``link_reachable``
     - in
     - Link states and the REACH bits of every plane
   * - ``link_hold``
     - out
     - High for 16,384 cycles after reset. The top keeps the lock of every
       plane link low while it is set.
   * - ``hub_session_entry_valid``, ``_source``, ``_ack``, ``_up``
     - in
     - A session entry received, with its flags
   * - ``hub_session_other_valid``, ``_source``
     - in
     - Two notes of other entries received, from any source
   * - ``session_hub_entry_valid``, ``session_hub_entry``,
       ``hub_session_entry_ready``
     - out, out, in
     - Session entries to send
   * - ``session_open``
     - out
     - One bit per peer, set while its session is UP
   * - ``session_credit_flush_valid``, ``_source``, ``credit_session_flush_ready``
     - out, out, in
     - Flush of the credit scheduler. Valid is held until ready.
   * - ``session_sched_flush_valid``, ``_dest``, ``sched_session_flush_ready``
     - out, out, in
     - Flush of the VOQ scheduler
   * - ``session_egress_flush_valid``, ``_source``, ``egress_session_flush_ready``
     - out, out, in
     - Flush of the egress
   * - ``cell_arrival_valid``, ``cell_arrival_source``
     - in
     - Beat 0 of a data cell on each plane, with its source
   * - ``cell_end_valid``, ``cell_end_good``
     - in
     - The last beat of a cell on each plane, and whether its check passed
   * - ``quiet_drop``
     - out
     - A data cell whose check passed arrived from a peer whose session is
       not UP (error status bit 5)
   * - ``flush_event``
     - out
     - A flush started

Flush in the VOQ scheduler
--------------------------

The scheduler's engine runs the flush of a destination as eight operations of
a fourth kind, one per class. They are queued in the grant FIFO two cycles
after the flush is taken, behind every grant entry of the destination that
passed the hub, and take the slot of a grant entry that arrives in the same
cycle (that grant is dropped and comes again with its refresh). A flush
operation runs through the six stages as a return does and holds the issue of
its VOQ in the same way. At commit it writes the state with the grant and
returned totals at zero, the steps that were requested and not sent moved
down by the credit used so far (``G`` less the balance) and requested again
from zero, and the returned cells kept at the front. It clears the balance,
clears the sequence number flag of the VOQ so the next cell is stamped 0 and
the next STATUS reports 0, and marks the REQUEST and STATUS entries as
changed. The hub drops them until the session is UP again, and the refresh
sends them after that.

Timing
------

``make synth`` with ``syn/synth_fi_session.f`` at ``NUM_FI=64 NUM_PLANES=8``
gives 7,566 cells, 1,252 of them registers, 1,040.8 um2 and a worst slack of
1,128.4 ps, from the entry scanner's peer through the load of an entry to a
``due_q`` flag. ``ats_fi_entry_rx`` meets the clock by 323.8 ps and
``ats_fi_entry_tx`` at 145.5 ps (route register, through the open bit of the
destination and the plane choice, to the route register), and the flush
operation leaves ``ats_fi_voq_sched`` at ``NUM_FI=64 VOQ_CELLS=1024`` at
150.1 ps, all at ``NUM_FI=64``.

Verification
------------

.. list-table:: Unit tests (``make test``)
   :header-rows: 1

   * - Test
     - What it shows
   * - ``fi_session_handshake``
     - No session entry and no UP session in the quiet time after reset,
       entries of the peer ignored in QUIET, UP through ``ACK`` and through
       another entry after a session entry but not before one, refresh in
       SYNC (4 to 7 entries in 384 cycles at ``REFRESH`` 64), the answer to
       the entry with ``ACK`` that brings a peer UP and to a late one, and
       the link hold-down of 16,384 cycles
   * - ``fi_session_settle``
     - A session entry without ``ACK`` ignored in the settle time and a flush
       after it, the egress flush taken before the credit flush, the other
       peers untouched, the quiet time after the flush, and a late ``ACK``
       after the settle time that does not flush and is answered
   * - ``fi_session_answer``
     - Entries with ``ACK`` refreshed in SYNC until an answer comes, UP on an
       answer with and without a session entry received, no answer to an
       answer in SYNC or UP, and one answer to each of four entries with
       ``ACK`` long after the settle time
   * - ``fi_session_pair_lost_answer``
     - Two session units, the peer reset at eight refresh phases and its
       first SYNC lost. Every entry of this FI in its settle time is lost,
       and the peer still comes UP within the settle time plus ``REFRESH``
       and two transits, after which the two send each other nothing for
       eight ``REFRESH`` intervals
   * - ``fi_session_pair_slow_refresh``
     - The same pair with ``REFRESH`` 256, above the settle time, at 16
       refresh phases and with nothing lost after the first SYNC. The peer
       comes UP within ``REFRESH`` and two transits, and the two then stay
       silent
   * - ``fi_session_pair_random_loss``
     - The same pair with a third of the entries lost both ways, at
       ``REFRESH`` 64 and 256 and 16 phases. Whichever session comes UP
       first, the other follows within ``REFRESH`` and two transits plus
       ``REFRESH`` for each entry lost since, and the two then stay silent
   * - ``fi_session_reclaim``
     - A peer reachable on one plane kept, the reclaim timer restarted by a
       return in reach, the reclaim within ``QUIET_TIME`` to ``QUIET_TIME`` +
       ``QUIET_TIME`` / 16 + 24 cycles, every peer reclaimed when every link
       is down, and no flush outside UP
   * - ``fi_session_quiet_drop``
     - One quiet drop pulse for checked cells from peers not UP, none for
       cells whose check failed, for cells other than data cells or for
       peers UP
   * - ``fi_session_random``
     - Random entries, outages and flush readiness with a reset in
       mid-operation; every flush taken by all three units
   * - ``fi_entry_session``, ``fi_entry_8_planes_session``
     - The hub's filter both ways with random open peers: session entries
       delivered with their ``ACK``, entries of closed peers and flagged
       entries dropped and counted, notes of every other entry, session
       entries sent to closed peers
   * - ``fi_voq_sched_flush``, ``fi_voq_sched_flush_seed4``
     - Eleven flushes in mid-traffic, two of them back to back. The
       testbench stops its grants and drops the scheduler's entries for the
       destination for 200 cycles, as the hub would, then starts its model of
       the destination at zero. Every cell is sent exactly once over the
       sessions, sequence numbers restart at 0, and no cell leaves without a
       grant of the new session.

The testbench of the session unit acts as every peer and checks the times
against the ranges in the specification, not against the tick count. The
checker ``ats_fi_session_chk`` asserts that a session comes UP only from SYNC
and leaves UP only for QUIET with a flush pending, that a peer stays QUIET
while its flush is pending, that each flush names a peer that waits for it,
that the credit flush is never raised while the egress flush waits, the form
of every session entry, that ``UP`` is sent only with ``ACK``, and that the
hold-down ends once.

The credit protocol's message model (``make model``) has the answer rule as
well. Its run ``answer`` sends no entry without news, so an UP end has
nothing but answers for a peer in SYNC, and it shows that both sessions can
always come UP again while session entries are lost and overtaken. In a copy
without the answers, Rumur reaches a source left in SYNC after 12 steps. The
model does not check the bound on the time to come UP.

Two faults planted by hand in a copy of the unit, a settle time of four ticks
and a reclaim timer that never restarts, were caught by
``fi_session_settle`` and ``fi_session_reclaim`` in Verilator.

Not built or limited
--------------------

* The egress has no flush port yet, so ``ats_fi_top`` takes the egress flush
  at once and the egress neither forgets a flushed source nor drops its cells.
  Until it does, a flushed source can send a credit end that the credit
  scheduler has already released.
* Fabric runs in the four-state simulator at seed 1: ``fabric_one_packet``,
  ``fabric_random_unicast``, ``fabric_reset_mid_traffic``,
  ``fabric_reset_pe_alone`` and ``fabric_fi_power_off`` pass with the
  hold-down and the sessions. ``fabric_reset_fi_alone``,
  ``fabric_fi_double_reset`` and ``fabric_pe_reset_in_restart`` fail until
  the egress flushes a source (packets joined across a restart, and a credit
  end of an old session). None was run in Verilator, whose fabric build did
  not finish in the time at hand.
* A flush writes the state of all eight VOQs of the peer, so a VOQ that never
  carried traffic joins the refresh after it.
