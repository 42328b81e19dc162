Registers
=========

Both chips have an APB4 slave with 32-bit registers at byte addresses.
Every access completes in its first access cycle (``pready`` is high whenever
``psel`` and ``penable`` are), except a read of a counter's low word, which
has exactly three wait states and completes in its fourth access cycle. Reads of
an unmapped address return zero with ``pslverr`` high, and writes to an
unmapped address, a read-only register or a counter are ignored with
``pslverr`` high. Reserved bits read as zero and ignore writes. A write takes
effect in the cycle after its access phase.

Access types are RO (read only), RW (read and write), W1C (write one to clear)
and WO (write only, reads as zero).

Common registers
----------------

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - see fields
     - [31:16] 0x4154, [15:8] variant (1 FI, 2 PE), [7:0] version 1
   * - 0x004
     - ``PARAMS``
     - RO
     - see fields
     - FI: [7:0] ``NUM_FI``, [11:8] ``NUM_PLANES``, [31:16] ``VOQ_CELLS``
       divided by 64. PE: [7:0] ``NUM_LINKS``, [31:16] ``PE_CELLS`` divided
       by 64.
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``: links may train and carry traffic. While 0, every link
       is held DOWN and the FI host ports hold ``tready`` low.
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - [0] ``INIT_DONE``: every initialization sweep has finished
   * - 0x010
     - ``ERR_STATUS``
     - W1C
     - 0
     - One bit per error event (table below), set when the event occurs
   * - 0x014
     - ``ERR_ENABLE``
     - RW
     - 0
     - ``irq`` is high while ``ERR_STATUS & ERR_ENABLE`` is not zero
   * - 0x020
     - ``NODE_ID``
     - RW
     - 0
     - FI: [5:0] node number. PE: [2:0] plane number.
   * - 0x024
     - ``LINK_ENABLE_LO``
     - RW
     - all ones
     - Bit ``i`` enables link ``i`` (FI plane ``i``), links 0 to 31
   * - 0x028
     - ``LINK_ENABLE_HI``
     - RW
     - all ones
     - PE links 32 to 63 (FI: reserved)
   * - 0x02C
     - ``LINK_CFG``
     - RW
     - 0x0400_0800
     - [0] ``CHECK_PEER``, [15:8] ``CRC_ERR_LIMIT`` (reset 8),
       [31:16] ``CRC_ERR_WINDOW`` in cycles (reset 1,024)
   * - 0x030
     - ``REFRESH``
     - RW
     - 4,096
     - [15:0] refresh interval of every owned control entry, in cycles, 0
       for 65,536
   * - 0x040 to 0x04C
     - ``LINK_STATE0`` to ``LINK_STATE3``
     - RO
     - 0
     - Two bits per link (0 DOWN, 1 TRAINING, 2 UP), 16 links per register
   * - 0x200
     - ``TBL_ADDR``
     - RW
     - 0
     - [15:0] entry index, [19:16] table (0 route, 1 group, 2 source weight)
   * - 0x204, 0x208
     - ``TBL_WDATA0``, ``TBL_WDATA1``
     - RW
     - 0
     - Entry data, low and high word
   * - 0x20C
     - ``TBL_CMD``
     - WO
     - 0
     - [0] write the entry, [1] read the entry
   * - 0x210
     - ``TBL_STATUS``
     - RO
     - 0
     - [0] ``BUSY``, [1] ``ERROR`` (bad table or index, or a command during
       initialization), cleared by the next command
   * - 0x214, 0x218
     - ``TBL_RDATA0``, ``TBL_RDATA1``
     - RO
     - 0
     - Entry data of the last completed read

A table command is accepted while ``BUSY`` is 0 and completes within 64
cycles. A command written while ``BUSY`` is 1 is ignored and sets ``ERROR``.
A write to an entry in use takes effect for cells that look the entry up
after the write completes, and a cell that looked it up before uses the old
value. Nothing else orders a table write against traffic.

FI registers
------------

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Reset
     - Fields
   * - 0x100
     - ``SEG_LEN``
     - 16
     - [6:0] segment length in cells, used held to 1 to 88 (packer
       chapter). A write is refused, and the register keeps its value, when
       ``NUM_PLANES`` x (2 x (length + 38) + 16) + 32, with the length as
       written, is more than 4,096 minus ``TOTAL_LIMIT`` minus
       ``MCAST_TOTAL_PAUSE`` at the time of the write (the multicast reserve
       of the egress chapter)
   * - 0x104
     - ``IDLE_CLOSE``
     - 512
     - [15:0] cycles before an idle open cell holding a packet end is closed
   * - 0x108
     - ``VOQ_ALPHA``
     - 1
     - [2:0] a queue is at its threshold when its length is at least the free
       cells shifted right by this amount
   * - 0x110 to 0x12C
     - ``CLASS_THRESHOLD0`` to ``7``
     - ``VOQ_CELLS``
     - [15:0] cells a class may hold in the VOQ buffer
   * - 0x130 to 0x144
     - ``SCHED_WEIGHT0`` to ``5``
     - 1
     - [7:0] weight of class 0 to 5 in the VOQ scheduler
   * - 0x148
     - ``REQUEST_WINDOW``
     - 128
     - [13:0] cells requested and not yet granted, per VOQ
   * - 0x14C
     - ``GRANT_LIFETIME``
     - 2,048
     - [15:0] cycles a grant may stay unused before it is returned, reset to
       ``REFRESH`` / 2
   * - 0x150
     - ``CREDIT_POOL``
     - 44
     - [13:0] credits this FI grants for each of its own plane links that
       is UP, so 352 in all with eight links UP
   * - 0x154
     - ``TOTAL_LIMIT``
     - 2,048
     - [13:0] credits outstanding plus unicast cells in the egress buffer
   * - 0x158
     - ``SOURCE_CAP``
     - 264
     - [13:0] credits outstanding per source and class, at least a flow's
       share of the pool plus its longest segment (Grants in the credit
       protocol chapter)
   * - 0x160 to 0x17C
     - ``CLASS_LIMIT0`` to ``7``
     - 2,048
     - [13:0] credits outstanding plus egress unicast cells, per class
   * - 0x180
     - ``LOSS_TIMEOUT``
     - 4,096
     - [15:0] cycles a unicast flow may stay blocked on one number, reset to
       ``REFRESH``
   * - 0x184
     - ``MCAST_TIMEOUT``
     - 4,096
     - [15:0] cycles a multicast segment may stay open
   * - 0x188
     - ``PORT_MAP``
     - 0xE4
     - Bits ``2i+1:2i`` give the egress port for flows from source host port
       ``i``
   * - 0x190 to 0x1A4
     - ``EGRESS_WEIGHT0`` to ``5``
     - 1
     - [7:0] weight of class 0 to 5 at the egress ports
   * - 0x1A8
     - ``MCAST_PAUSE``
     - 768
     - [15:0] multicast cells of complete packets held above which every
       multicast class is paused
   * - 0x1AC
     - ``MCAST_RESUME``
     - 640
     - [15:0] multicast cells of complete packets held below which pause is
       lifted
   * - 0x1B0
     - ``EPOCH_MIN``
     - 1,024
     - [15:0] minimum cycles between two multicast epoch changes
   * - 0x1B4
     - ``QUIET_TIME``
     - 8,192
     - [15:0] quiet time of a new session, in cycles
   * - 0x1B8
     - ``STOP_MARGIN``
     - 64
     - [15:0] cells below a queue's admission limit at which its stop bit is
       raised, the room a host needs to react
   * - 0x1BC
     - ``STOP_HYSTERESIS``
     - 32
     - [15:0] cells below the raise level at which a stop bit is lowered
   * - 0x1C0
     - ``MCAST_TOTAL_PAUSE``
     - 1,024
     - [15:0] multicast cells held, open segments included, above which every
       multicast class is paused
   * - 0x1C4
     - ``MCAST_TOTAL_RESUME``
     - 896
     - [15:0] multicast cells held, open segments included, below which that
       pause is lifted

Every FI register in this table is RW.

PE registers
------------

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Reset
     - Fields
   * - 0x100 to 0x114
     - ``OUT_WEIGHT0`` to ``5``
     - 1
     - [7:0] weight of class 0 to 5 at every output
   * - 0x118
     - ``ALPHA``
     - 0x249249
     - Bits ``3c+2:3c`` give the dynamic threshold shift of class ``c``: an
       output's class queue is at its threshold when it holds at least the
       free cells shifted right by this amount
   * - 0x11C
     - ``MCAST_CAP``
     - ``PE_CELLS * 5 / 16 - NUM_LINKS - 16``
     - [15:0] multicast cells held plus allowance outstanding. The reset
       value leaves unicast its average share at full load (11/16 of the
       buffer, 2,816 of 4,096 rows) and the rows of the write pipeline free:
       1,200 at 4,096 rows and 64 links, 288 at 1,024 rows and 16 links. The
       smallest value that takes effect is 127, the longest segment, and a
       smaller value acts as 127. It must not exceed
       ``PE_CELLS`` / 2.

Every PE register in this table is RW.

Tables
------

.. list-table::
   :header-rows: 1

   * - Table
     - Chip
     - Entries
     - Data
     - Reset
   * - 0 route
     - PE
     - ``NUM_LINKS``, indexed by destination FI
     - [5:0] output link, [31] valid
     - Entry ``d`` routes to link ``d`` and is valid
   * - 1 group
     - PE
     - 4,096, indexed by group
     - Member mask of destination FIs, FIs 0 to 31 in ``WDATA0`` and 32 to 63
       in ``WDATA1``
     - Zero
   * - 2 source weight
     - FI
     - ``NUM_FI`` x 8, index ``8 * source + class``
     - [7:0] DWRR weight of the source in classes 0 to 5
     - 1

Error status
------------

A bit of ``ERR_STATUS`` is set two cycles after its event is seen at the CSR
block's inputs, and stays set until software writes one to it. When
an event and a clearing write meet in one cycle, the bit stays set. ``irq`` is
high while ``ERR_STATUS & ERR_ENABLE`` is not zero. Bits marked reserved read
as zero.

.. list-table::
   :header-rows: 1

   * - Bit
     - FI event
     - PE event
   * - 0
     - A host packet was dropped, for any reason
     - A cell failed the header check or overflowed its input's elastic buffer
   * - 1
     - A plane link left UP
     - A link left UP
   * - 2
     - A cell or control beat had a bad CRC
     - A cell or control beat had a bad CRC
   * - 3
     - A control entry was dropped anywhere in the chip
     - A control entry was dropped anywhere in the chip
   * - 4
     - A unicast cell was declared lost
     - A unicast cell found the buffer full and was dropped
   * - 5
     - A cell arrived for a flow in its quiet time and was dropped
     - A unicast cell with a good CRC was routed to a link that is not UP and
       was dropped
   * - 6
     - A table command failed
     - A table command failed
   * - 7
     - A link went down on its CRC error limit
     - A link went down on its CRC error limit
   * - 8
     - A host packet was dropped as malformed
     - A multicast segment was dropped for lack of allowance or room
   * - 9
     - A multicast reassembly timed out
     - reserved
   * - 10
     - A multicast cell was dropped for lack of egress room
     - reserved
   * - 11
     - A plane queue went over its bound
     - reserved
   * - 12
     - The credit scheduler's pool count or a class count of credit
       outstanding went below zero, which only lost conservation causes
     - reserved

Counters
--------

Every statistics counter is 64 bits wide, counts from zero after reset and
wraps. It sits at the address of its low word, and its high word is at the
next address. A read of the low word captures the whole counter and returns
its low half, and a read of the high word of any counter returns the high
half of the counter last captured. To read a counter atomically, read its low
word and then its high word with no other counter read in between.

A read of a low word returns a count that includes every event seen at the
CSR block's inputs four or more cycles before the read's setup phase and no
event seen after the setup phase. Events in between may or may not be
included. Several events for one counter in one cycle, and events for one
counter in consecutive cycles, are each counted.

Counter arrays
^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Address
     - Chip
     - Array
   * - 0x1000 + 128 ``i`` + 8 ``f``
     - both
     - Link ``i``, field ``f`` from the link field table
   * - 0x3000 + 64 ``c`` + 8 ``f``
     - FI
     - Class ``c``, field ``f`` from the class field table
   * - 0x3200 + 64 ``p`` + 8 ``f``
     - FI
     - Host port ``p``, field ``f`` from the host port field table
   * - 0x8000 + 8 ``q``
     - FI
     - ``VOQ_ENQ``: cells spliced onto queue ``q``
   * - 0xA000 + 8 ``q``
     - FI
     - ``VOQ_DEQ``: cells dequeued from queue ``q``
   * - 0xC000 + 8 ``q``
     - FI
     - ``VOQ_DROP``: cells refused at admission to queue ``q``
   * - 0x4000 + 64 ``o`` + 8 ``c``
     - PE
     - ``OUT_CELLS``: cells of class ``c`` (the class field of the cell
       header) handed to output link ``o`` while it was UP
   * - 0x5000 + 64 ``o`` + 8 ``c``
     - PE
     - ``OUT_REFUSED``: cells of class ``c`` for output ``o`` refused at the
       output's dynamic threshold
   * - 0x6000 + 64 ``o`` + 8 ``c``
     - PE
     - ``OUT_FULL_DROP``: unicast cells of class ``c`` for output ``o``
       dropped because the buffer was full

Queue ``q`` is 8 times the destination FI plus the class for a unicast queue,
and 512 plus the class for a multicast queue (0 to 519).

.. list-table:: Link fields
   :header-rows: 1

   * - Field
     - Chip
     - Counts
   * - 0
     - both
     - Data cells sent
   * - 1
     - both
     - Good data cells received
   * - 2
     - both
     - Control beats sent
   * - 3
     - both
     - Good control beats received
   * - 4
     - both
     - Cells and control beats dropped for a bad CRC or framing
   * - 5
     - both
     - Times the link left UP
   * - 6
     - both
     - Control entries dropped: by the link, by the FI entry hub's queue for
       this plane, or by the PE input's route and queue and the PE output's
       entry queue
   * - 7
     - PE
     - Cells that failed the header check
   * - 8
     - PE
     - Cells dropped at the input's elastic buffer
   * - 9
     - PE
     - Unicast cells with a good CRC received on this link and routed to a
       link that is not UP
   * - 10
     - PE
     - Unicast cells that found the buffer full
   * - 11
     - PE
     - Multicast segments dropped without allowance
   * - 12
     - PE
     - Pause changes received from the FI

.. list-table:: Class fields (FI)
   :header-rows: 1

   * - Field
     - Counts
   * - 0
     - Cells delivered to the host ports
   * - 1
     - Packets delivered to the host ports
   * - 2
     - Times the class was paused toward the planes
   * - 3
     - Packets discarded whole at reassembly
   * - 4
     - Unicast cells declared lost
   * - 5
     - Multicast cells dropped for lack of room

.. list-table:: Host port fields (FI)
   :header-rows: 1

   * - Field
     - Counts
   * - 0
     - Packets received from the host, every packet, dropped ones included
   * - 1
     - Bytes received from the host, the bytes that ``tkeep`` marks, dropped
       packets included
   * - 2
     - Packets sent to the host
   * - 3
     - Bytes sent to the host
   * - 4
     - Packets dropped, for any reason
   * - 5
     - Packets dropped as shorter than 64 bytes
   * - 6
     - Packets dropped as longer than 9,216 bytes
   * - 7
     - Packets dropped as malformed

Chip counters
^^^^^^^^^^^^^

These are 32 bits, wrap, clear on reset only, and are read without wait
states. Each counts every event of a cycle, so two host ports that drop a
packet in one cycle add two to ``PKT_DROP``.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Chip
     - Counts
   * - 0x300
     - ``PKT_DROP``
     - FI
     - Host packets dropped whole
   * - 0x304
     - ``HDR_DROP``
     - PE
     - Cells that failed the header check, overflowed an elastic buffer, or
       had no UP output
   * - 0x308
     - ``ENTRY_DROP``
     - both
     - Control entries dropped anywhere in the chip

Short link counters
^^^^^^^^^^^^^^^^^^^

The first register map's link counter addresses are kept. A read of one
returns the low word of a link counter with the same three wait states and
captures nothing for a high-word read.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Link field
   * - 0x400 + 16 ``i``
     - ``LINK_CELLS_TX``
     - 0
   * - 0x404 + 16 ``i``
     - ``LINK_CELLS_RX``
     - 1
   * - 0x408 + 16 ``i``
     - ``LINK_CRC_ERR``
     - 4
   * - 0x40C + 16 ``i``
     - ``LINK_DOWN``
     - 5
