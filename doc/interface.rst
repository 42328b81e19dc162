Antsirabe-PPS interface specification
=====================================

Antsirabe-PPS is a parallel packet switch fabric built from two chips. A fabric
interface (FI) connects four host ports to eight switching planes. A plane
element (PE) forms one plane and connects one link from every FI. Sixty-four
FIs and eight PEs make the full fabric. This specification says what you see
at the ports and registers of both chips, fully enough to build a model of the
fabric and verify the RTL against it.

Both chips are built from one source tree. The FI top is ``ats_fi_top`` and
the PE top is ``ats_pe_top``. The shared types named below are in the package
``ats_pkg``.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Top
     - Full size
     - Layout run
     - Fabric testbench
   * - ``NUM_FI`` (destination FIs)
     - FI
     - 64
     - 64
     - 4
   * - ``NUM_PLANES``
     - FI
     - 8
     - 8
     - 4 (one run at 8)
   * - ``VOQ_CELLS`` (VOQ buffer cells)
     - FI
     - 32,768
     - 1,024
     - 1,024
   * - ``EGRESS_CELLS``
     - FI
     - 4,096
     - 4,096
     - 4,096
   * - ``NUM_LINKS``
     - PE
     - 64
     - 16
     - 4
   * - ``PE_CELLS`` (shared buffer cells)
     - PE
     - 4,096
     - 1,024
     - 256

FI node numbers run from 0 to ``NUM_FI - 1``. In a fabric, FI ``n`` connects
its plane link ``p`` to link ``n`` of PE ``p``.

Clock and reset
---------------

Each chip has one clock ``clk`` (450 MHz) and one active-low asynchronous
reset ``rst_n``. Every port is synchronous to ``clk``. ``rst_n`` is asserted
asynchronously and released inside the chip through a two-stage synchronizer,
so the logic leaves reset on the second rising edge of ``clk`` after ``rst_n``
rises.

After reset, each RAM-backed structure is cleared by an initialization sweep.
Until every sweep has finished, the chip is initializing:

* every ``tready`` toward the hosts is low and every ``tvalid`` toward the
  hosts is low,
* every plane link transmits nothing and stays DOWN,
* APB accesses to registers complete normally, because registers are flops
  and need no sweep, but a table command is refused and sets
  ``TBL_STATUS.ERROR``,
* the ``INIT_DONE`` bit of the ``STATUS`` register reads 0.

An APB access in the first cycle after reset ends is accepted as above. The
sweep of the largest full-size table takes at most 33,000 cycles.

An FI that leaves reset starts a new session toward every other FI. It keeps
every plane link DOWN for 16,384 cycles after reset (twice the reset value of
``QUIET_TIME``), or until its initialization sweep ends if that is later, and
takes no cell or entry from a peer until their session is UP. The rules for
that are in the credit protocol chapter.

FI ports
--------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``host_fi_tvalid``
     - in
     - 4
     - AXI4-Stream from each host port (slave)
   * - ``host_fi_tready``
     - out
     - 4
     -
   * - ``host_fi_tdata``
     - in
     - 4 x 512
     -
   * - ``host_fi_tkeep``
     - in
     - 4 x 64
     -
   * - ``host_fi_tlast``
     - in
     - 4
     -
   * - ``host_fi_tuser``
     - in
     - 4 x 16
     - ``host_rx_user_t``: class, multicast flag, destination
   * - ``fi_host_stop``
     - out
     - 520
     - Stop per queue, shared by the four host ports: bit ``8 x dest + class``
       for unicast, ``512 + class`` for multicast. A bit rises when the
       queue's cells, open cells included, reach its admission limit less
       ``STOP_MARGIN``, and falls below that level less ``STOP_HYSTERESIS``
       (see the packer chapter)
   * - ``fi_host_tvalid``
     - out
     - 4
     - AXI4-Stream to each host port (master)
   * - ``fi_host_tready``
     - in
     - 4
     -
   * - ``fi_host_tdata``
     - out
     - 4 x 512
     -
   * - ``fi_host_tkeep``
     - out
     - 4 x 64
     -
   * - ``fi_host_tlast``
     - out
     - 4
     -
   * - ``fi_host_tuser``
     - out
     - 4 x 16
     - ``host_tx_user_t``: class, source FI, source host port, multicast flag
   * - ``fi_pcs_tx``
     - out
     - ``NUM_PLANES`` x ``pcs_beat_t``
     - Beats to each plane link's PCS
   * - ``pcs_fi_rx``
     - in
     - ``NUM_PLANES`` x ``pcs_beat_t``
     - Beats from each plane link's PCS
   * - ``pcs_fi_lock``
     - in
     - ``NUM_PLANES``
     - PCS lock
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - APB4 slave
   * - ``apb_paddr``
     - in
     - 16
     - Byte address, bits 1:0 ignored
   * - ``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``
     - in
     - 32, 4, 3
     - ``pstrb`` must be all ones for a write, ``pprot`` is ignored
   * - ``apb_prdata``, ``apb_pready``, ``apb_pslverr``
     - out
     - 32, 1, 1
     -
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled error status bit is set

The four host ports are indexed 0 to 3, and a port array is packed with port 0
in the least significant position.

PE ports
--------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1 each
     - As in the FI
   * - ``pe_pcs_tx``
     - out
     - ``NUM_LINKS`` x ``pcs_beat_t``
     - Beats to each link's PCS
   * - ``pcs_pe_rx``
     - in
     - ``NUM_LINKS`` x ``pcs_beat_t``
     - Beats from each link's PCS
   * - ``pcs_pe_lock``
     - in
     - ``NUM_LINKS``
     - PCS lock
   * - APB4 slave and ``irq``
     -
     -
     - As in the FI

Host interface
--------------

A host sends a packet as one AXI4-Stream transfer sequence ending with
``tlast``. Bytes are little-endian within ``tdata`` (byte ``i`` is
``tdata[8*i+7:8*i]``) and ``tkeep`` must be contiguous from byte 0. Every
transfer but the last must have all 64 ``tkeep`` bits set. ``tuser`` is
sampled on the first transfer of a packet.

.. list-table:: ``host_rx_user_t`` (ingress ``tuser``)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``traffic_class``
     - Class 0 to 7. Classes 6 and 7 are strict priority.
   * - 3
     - ``mcast``
     - 1 for multicast
   * - 15:4
     - ``dest``
     - Destination FI (unicast, bits 9:4) or multicast group (0 to 4,095)

A packet of 64 to 9,216 bytes is accepted. A shorter or longer packet, a
transfer with ``tkeep`` zero or not contiguous, or a non-last transfer without
a full ``tkeep`` is dropped whole and counted in ``PKT_DROP``. A unicast packet
to a destination at or above ``NUM_FI`` is dropped and counted the same way.
A packet sent to the FI's own node number is switched through the fabric like
any other.

At the egress, each delivered packet is one transfer sequence with the same
byte layout. A packet is sent without gaps once its first transfer is valid.

.. list-table:: ``host_tx_user_t`` (egress ``tuser``)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``traffic_class``
     - Class of the packet
   * - 8:3
     - ``src_fi``
     - Source FI
   * - 10:9
     - ``src_port``
     - Source host port
   * - 11
     - ``mcast``
     - 1 for multicast
   * - 15:12
     -
     - Zero

A flow is a source FI, source host port and class. Every packet of a unicast
flow leaves on egress port ``PORT_MAP[src_port]`` of its destination (identity
by default), and packets of one flow are delivered in the order they were sent.
Multicast packets keep this order within each group, and packets of one flow to
different groups may leave in either order.
The four host ports of an FI share one destination, so a port that holds
``tready`` low slows its own FI's class for every sender to that FI.

Cells
-----

A cell is 256 bytes: a 16-byte header and fifteen 16-byte payload chunks. On
a plane link a cell is eight 256-bit beats. Beat 0 carries the header in bits
127:0 and payload chunk 0 in bits 255:128. Beat ``b`` (1 to 7) carries chunk
``2b - 1`` in bits 127:0 and chunk ``2b`` in bits 255:128. Byte ``i`` of a
chunk is bits ``8*i+7:8*i``.

Packets are packed back to back into the cells of one segment. A segment is
the run of cells from one host port to one queue between two closes at a
packet end. A packet always starts on a chunk boundary, so every packet but
the last one of a cell is followed by less than 16 bytes of padding. The
packer closes a cell when it is full, when it holds a packet end and its
segment has reached ``SEG_LEN`` cells, or when it has been idle for
``IDLE_CLOSE`` cycles while holding a packet end. The last two also end the
segment.

.. list-table:: Cell header (``cell_header_t``)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``cell_type``
     - 1 unicast, 2 multicast
   * - 4:2
     - ``traffic_class``
     -
   * - 10:5
     - ``src_fi``
     - Source FI
   * - 12:11
     - ``src_port``
     - Source host port
   * - 24:13
     - ``dest``
     - Destination FI (unicast) or group (multicast)
   * - 36:25
     - ``seq``
     - Sequence number, stamped when the cell leaves its queue
   * - 38:37
     - ``epoch``
     - Multicast epoch of the source
   * - 39
     - ``seg_start``
     - First cell of a segment
   * - 40
     - ``seg_end``
     - Last cell of a segment
   * - 47:41
     - ``seg_len``
     - Cells in the segment, on the first cell of a multicast segment, else 0
   * - 48
     - ``cont``
     - Payload chunk 0 continues a packet from the previous cell
   * - 52:49
     - ``num_chunks``
     - Payload chunks holding data, 1 to 15
   * - 55:53
     - ``num_ends``
     - Packets that end in this cell, 0 to 4
   * - 87:56
     - ``ends``
     - For end ``k`` (bits ``56+8k+7:56+8k``), the last chunk (bits 3:0, 0 to
       14) and the valid bytes in it minus one (bits 7:4). Ends are in
       ascending order and unused ends are zero.
   * - 95:88
     -
     - Zero
   * - 127:96
     - ``crc``
     - CRC-32 of the 256 bytes of the cell with this field taken as zero

Chunks after the last end, up to ``num_chunks``, hold the start of a packet
that continues in the next cell of the segment. The last cell of a segment has
no such chunks. The CRC is the CRC-32 of IEEE 802.3 (reflected, polynomial
0x04C11DB7, initial value all ones, final complement) over the bytes of the
cell in beat order, byte ``i`` of a beat being bits ``8*i+7:8*i``.

Sequence numbers are 12 bits and wrap. Unicast cells are numbered per source
FI, destination FI and class. Multicast cells are numbered per source FI and
class, and the cells of one multicast segment carry consecutive numbers.

Plane link
----------

A plane link carries one beat per cycle in each direction. Each beat is a
``pcs_beat_t``:

.. list-table:: ``pcs_beat_t``
   :header-rows: 1

   * - Field
     - Meaning
   * - ``valid``
     - A beat is present. A cycle without a beat is idle.
   * - ``control``
     - 1 for a control beat, 0 for a cell beat
   * - ``sop``
     - 1 on a control beat and on beat 0 of a cell
   * - ``data``
     - 256 bits

The receiver finds framing only from these bits, never from the data.

Every chip runs a 33-cycle frame from reset. Cycle 32 is the control slot and
cycles 0 to 31 are data slots. In the control slot every link sends a control
beat, which is also the keepalive. In a data slot a link sends a cell beat, an
extra control beat if it has no cell beat to send and has entries waiting, or
nothing. A link with phase ``p`` starts a cell only in data slots whose index
is ``p`` modulo 8, so it sends at most four cells per frame. The phase of an FI
link is its plane number and the phase of a PE link is its link number modulo
8. A cell whose beats reach the control slot pauses for that cycle and goes on
in the next data slot.

A control beat carries four 56-bit entries in bits 223:0 (entry ``k`` in bits
``56k+55:56k``) and a CRC-32 in bits 255:224 computed over the 32 bytes of the
beat with those bits taken as zero. An entry of type 0 is empty.

A receiver drops a cell or control beat whose CRC is wrong and counts it. A
cell cut short by a control beat, a ``sop`` or loss of lock is dropped and
counted the same way.

Control entries
---------------

Control is absolute state, refreshed. Every entry carries a cumulative count
or an absolute value, and every sender sends each entry it owns again at least
once per ``REFRESH`` cycles, changed entries first. Any entry can be lost
without harm beyond delay. A cumulative count is 14 bits and wraps, and a
receiver takes a count only if it is ahead of the last count it took by 1 to
8,191. Entries of one sender may travel over different planes and overtake
each other, and this rule discards the stale ones.

.. list-table:: Entry layout (``ctrl_entry_t``)
   :header-rows: 1

   * - Bits
     - Field
   * - 55:52
     - ``entry_type``
   * - 51:0
     - Body

.. list-table:: Entry types
   :header-rows: 1

   * - Type
     - Name
     - Scope
     - Body
   * - 1
     - HELLO
     - link
     - ``hello_body_t``: sender's link state (bits 17:16), PE flag (bit 15),
       node number (14:9), plane (8:6), link number (5:0, the plane in an
       FI)
   * - 2
     - PAUSE
     - link, FI to PE
     - ``pause_body_t``: bit ``c`` of bits 7:0 set pauses multicast class
       ``c``, bits 21:8 carry the cumulative multicast cells the FI wants
       on this link and bits 35:22 those it has sent, both counted in the
       link session
   * - 3
     - REACH
     - link, PE to FI
     - ``reach_body_t``: bit 32 selects FIs 0 to 31 or 32 to 63, bits 31:0
       say which of them this plane reaches
   * - 4
     - ALLOW
     - link, PE to FI
     - ``allow_body_t``: cumulative multicast cells the FI may send on this
       link, counted in the link session
   * - 8
     - REQUEST
     - addressed
     - ``request_payload_t``
   * - 9
     - STATUS
     - addressed
     - ``status_payload_t``
   * - 10
     - GRANT
     - addressed
     - ``grant_payload_t``
   * - 11
     - DISCARD
     - addressed
     - ``discard_payload_t``, or ``mcast_discard_payload_t`` when payload
       bit 33 (``mcast``) is set

An addressed entry has the body ``addr_entry_t``: destination FI (bits 51:46),
source FI (45:40), class (39:37), flags (``SYNC`` 34, ``ACK`` 35, ``UP`` 36)
and a 34-bit payload (33:0).
Every payload bit not given below is zero.

.. list-table:: Addressed entry payloads
   :header-rows: 1

   * - Entry
     - Bits
   * - REQUEST
     - ``seg_end`` 13:0, ``req_total`` 27:14
   * - STATUS
     - ``next_seq`` 11:0, ``ret_total`` 25:12
   * - GRANT
     - ``grant_total`` 13:0
   * - DISCARD
     - ``seq_a`` 11:0, ``seq_b`` 23:12, ``b_valid`` 24
   * - DISCARD, multicast
     - ``seq_first`` 11:0, ``seq_cut`` 23:12, ``plane`` 26:24, ``mcast`` 33

A PE switches addressed entries, not beats, to the output link of their
destination FI and packs them into that output's control beats. Its entry
queues drop on overflow and count the drops. Link entries are consumed by the
link at the far end. The meaning of the addressed entries and their flags is
given in the credit protocol chapter.

Link state
----------

A link is DOWN after reset, TRAINING once its PCS is locked and it is enabled,
and UP once it has received two good HELLO entries from its peer that show the
peer TRAINING or UP (and, when ``CHECK_PEER`` is set, the expected node and
plane). A link goes DOWN from TRAINING or UP on loss of lock, when it is
disabled, when no beat of any kind arrives for 48 cycles, or when
``CRC_ERR_LIMIT`` CRC errors arrive within ``CRC_ERR_WINDOW`` cycles. A link
that goes DOWN stays DOWN for at least one frame. The FI removes a plane from
every allocator within 64 cycles of its link leaving UP.

.. include:: spec/link.rst

.. include:: spec/packer.rst

.. include:: spec/sched_spray.rst

.. include:: spec/pe.rst

.. include:: spec/egress.rst

.. include:: spec/registers.rst

.. include:: spec/credit.rst

.. include:: spec/targets.rst
