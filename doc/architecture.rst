Architecture
============

Antsirabe-PPS is a parallel packet switch. Each fabric interface (FI) takes
packets from four host ports, packs them into 256-byte cells, holds the cells
in virtual output queues (VOQs), and sprays the cells of every destination over
the switching planes in round robin. Each plane is one plane element (PE), an
output-queued switch with one link to every FI. The destination FI puts every
flow back in order and unpacks the cells into packets on its own host ports.

::

       host ports                                              host ports
   4 x 512-bit AXIS in                                      4 x 512-bit AXIS out
           |                                                          ^
   +-------v---------------------- FI ----------------------------+   |
   | packer -> VOQ buffer manager -> VOQ scheduler -> spray       |   |
   |   (open cells,    (32,768 cells,   (credits,     (per-dest   |   |
   |    16-byte         512 VOQs)        one cell      round       |   |
   |    packing)                         per slot)     robin)      |   |
   |                                                     |         |   |
   |                     plane links (8) <---------------+         |   |
   |                          |  ^                                 |   |
   |   credit scheduler <-----+  +-----> resequencer -> egress ----+---+
   +--------------------------|--^----------------------------------+
                              v  |
            +---------------- PE (one per plane) ----------------+
            | ingress (links, header check, route table)          |
            |   -> shared buffer (output queues) -> out scheduler |
            | control entry switch (addressed entries per output) |
            +-----------------------------------------------------+

The fabric at full size has 64 FIs and eight PEs of 64 links, 51.2 Tb/s with
eight traffic classes. Both chips are built from one source tree and run one
clock at 450 MHz.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Top module
     - Chip
     - Job
   * - Packer
     - ``ats_fi_packer``
     - FI
     - Packs host packets into one open cell per host port and queue
   * - VOQ buffer manager
     - ``ats_fi_voq_bm``
     - FI
     - Cell buffer, VOQ linked lists, free list, admission thresholds
   * - VOQ scheduler and credit requester
     - ``ats_fi_voq_sched``
     - FI
     - Requests credit in whole segments and issues one cell per data slot
   * - Egress credit scheduler
     - ``ats_fi_credit_sched``
     - FI
     - Grants credit from the pool, strict and DWRR among sources
   * - Spray allocator and plane queues
     - ``ats_fi_spray``
     - FI
     - Per-destination round robin over healthy planes, plane queues
   * - Plane link layer
     - ``ats_link``
     - both
     - Framing, CRC, control beats, link state
   * - Resequencer
     - ``ats_fi_reseq``
     - FI
     - Per-flow reorder from the per-plane lists
   * - Reassembly and egress
     - ``ats_fi_egress``
     - FI
     - Egress buffer, reassembly, host port scheduling
   * - PE ingress
     - ``ats_pe_ingress``
     - PE
     - Links, header check, route table, control entry switch
   * - PE shared buffer
     - ``ats_pe_buffer``
     - PE
     - Banked output-queued cell memory
   * - PE output scheduler
     - ``ats_pe_out_sched``
     - PE
     - Per-output class arbitration
   * - CSR and statistics
     - ``ats_csr``
     - both
     - APB4 registers, tables, counters, interrupt

Data path
---------

A cell is sprayed by the model of "Design and Analysis of a Fully-Distributed
Parallel Packet Switch with Buffered Demultiplexers" (section 5). Every link
runs a 33-cycle frame whose last cycle is a control slot, and the FI ingress
path advances only on the 32 data slots. At most one cell enters the spray per
data slot, and each plane link drains one cell per eight data slots, so a
plane queue never holds more than N - ceil(N/K) cells (56 at N = 64, K = 8).
The scheduler also issues a cell only when the plane that its destination's
allocator picks next has room, which keeps the bound when a destination has
lost a plane.

Control is carried as absolute or cumulative state in 56-bit entries, four to
a control beat, and refreshed. An entry may be lost or overtaken without harm
beyond delay. Credits make isolation structural: cells in flight to a
destination never exceed its credit pool, so unicast traffic cannot back up a
PE output queue.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - Item
     - Figure
   * - Link cell rate
     - 4 cells per 33 cycles, 104.7 Gb/s of payload per link at 450 MHz
   * - FI payload capacity
     - 837.8 Gb/s for an offered 800 Gb/s
   * - Credit pool
     - 352 cells per destination, 44 per plane on average
   * - Plane queue bound
     - 56 cells at 64 FIs and 8 planes
   * - PE buffer
     - 64 cells per link
   * - FI egress buffer
     - 4,096 cells

The chapters of the specification (``interface.rst``) give every rule seen at
the ports and registers. The design notes in ``doc/design`` describe each
unit's structure, its RAMs and its worst cases.
