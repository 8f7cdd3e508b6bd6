I/O coherence bridge
====================

Not yet implemented. This page is its specification.

Function
--------

Each of the N_IOP AXI4 slave ports (IOP_DATA_W 64 or 128, IOP_ID_W ID bits, INCR and WRAP
bursts, byte strobes, SLVERR/DECERR) becomes a source of line requests on the ingress's I/O
input (``iob_req_*``): a read becomes one GetV per line touched (read-once: the home does not
track the I/O master); a write becomes one PutV per line touched with the strobes as byte
enables (write-unique: holders are invalidated and a dirty owner's line is forwarded and merged
under the I/O bytes before the write, the partial-write merge against dirty snooped data).

Ordering
--------

AXI ID ordering: responses for one ID return in request order; different IDs complete out of
order. Per port a reorder table indexed by ID keeps the per-ID order while line requests of
different IDs proceed in parallel.

Errors
------

A request the bridge cannot serve (an address outside the physical address width, an exclusive
access) answers SLVERR or DECERR as the AXI4 specification defines, and pulses the
FLT_IOP_PROTO fault.

Until it exists
---------------

The I/O ports tie AWREADY, WREADY and ARREADY low and never answer.
