Performance targets
===================

The fabric is measured at its host ports. Every source offers its packets on
a fixed schedule, whatever ``tready`` does, so traffic that the fabric holds
back in a host counts as offered and not delivered. Delivered bytes are
counted per transfer at the egress ports, by the source in ``tuser``. A host
port's full rate is 200 Gb/s, which is 86.8% of its transfer slots (512 bits
at 450 MHz), and a rate below is given as a share of those slots. The
figures hold for a fabric of four FIs, with the planes given for each target.

Throughput
----------

With eight planes, every host port offers its full rate in class 0. Packet
lengths are drawn evenly from 64 to 9,216 bytes, and each packet goes to a
destination FI drawn evenly from all FIs, its own included. Every egress port
holds ``tready`` high. After 20,000 cycles of warm-up, the bytes that the
egress ports pass in the next 100,000 cycles must be at least 97% of the bytes
offered in the same cycles.

Fairness
--------

With four planes, host port 0 of each of the four FIs offers its full rate
of 9,216-byte packets in class 0 to port 0 of FI 0, which holds the source
weights 1, 1, 2 and 4 (``SOURCE_WEIGHT`` entries of class 0). A source's share
is its bytes over the bytes of all four, counted from a common start.

After 5,000 cycles of warm-up, the egress bytes are counted over the next
20,000 cells of payload (4,800,000 bytes). Each source's share must be within
2% of its weight's share, taken relative to that share (0.245 to 0.255 for
weight 2).

Isolation
---------

Each isolation case is run twice from reset with the same schedules, once
with the hotspot and once without it, and every host honours the stop vector
with a reaction time of 32 cycles. For every flow outside the hotspot, the
bytes its packets pass at the egress ports in the measuring window must be at
least 99% of the bytes it offered in the window. The 99th-percentile latency of those
packets offered in the window, from the scheduled offer to the last transfer
at the egress port, must be at most 1.2 times that of the run without the
hotspot.

In the main case, with eight planes, a flow is one source host port and one
destination FI, and every host port offers 60% of its
transfer slots, in packets of 64 to 2,048 bytes in classes drawn evenly from 0
to 5. A packet goes to the hot FI 0 with a probability of one in four, and to
one of the other three FIs otherwise. FI 0's host ports take a transfer on 15%
of cycles, drawn at random, so FI 0 is offered four times what it drains. In
the run without the hotspot, the packets to FI 0 are drawn and left out, and
the time they would have taken stays idle, so every other packet keeps its
scheduled offer. The window is 30,000 cycles after 10,000 cycles of warm-up.

In the second case, with four planes, a flow is one source host port with
all its destinations. Ports 0, 2 and 3 of every FI offer 50% of their
transfer slots in packets of 64 to 9,216 bytes to FIs drawn from all four, in
classes 0 and 2 to 5. With the hotspot, port 1 of every FI also offers all of
its slots in class 1 to FI 0, in packets of 1,000 to 9,216 bytes. These leave
on FI 0's port 1, which is offered four times what it can pass. Every egress
port holds ``tready`` high. The window is 30,000 cycles after 5,000 cycles of
warm-up.
