Atomic unit
===========

Not yet implemented. This page is its specification.

Function
--------

Far atomics arrive on the REQ link as ATOMIC with ``aop`` (ADD, AND, OR, XOR, SWAP, CAS, SMIN,
SMAX, UMIN, UMAX) and ``asize`` (32 or 64 bits); the operand (for CAS the compare value, and the
swap value in the other beat) follows on DAT as WR_DATA, at the byte lanes of ``addr``. The
protocol engine's AT rows recall the line (Fwd-GetM to an owner, Inv to every holder, the
requester included), so the home holds the only copy; the atomic unit then computes on the
line (memory data or the owner's forwarded data), writes the result line back through the
memory interface's write-back buffer, and returns the old line to the requester as DATA with
GRANT_NONE; the requester answers COMP_ACK.

Ordering: atomics to one line are serialized by the tracker like every request (wait chain);
the home collects the Inv-Acks itself (ack count 0 in the DATA).

Pipelining and latency (planned)
--------------------------------

One ALU stage per operand size after the line is present (32-bit and 64-bit add and compare,
about 1.1 ns at the ASAP7 slow corner, so one 2 ns stage), a second stage to merge the result
into the line; throughput one atomic per cycle per line held.

Until it exists
---------------

An ATOMIC request is matched by the AT rows and its memory data is returned as DATA with
GRANT_NONE, but no operation is computed and nothing is written back: clients must not issue
ATOMIC (listed in the README's known issues).
