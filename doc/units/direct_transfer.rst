Direct transfer
===============

Direct transfer (``rtl/dtx``) sends memory read data straight to the requester's home-to-client
DAT link, beat by beat, without staging the line, and drops the data of speculative reads that
the protocol engine did not use. Interfaces are fixed in ``doc/architecture.rst``; the DAT link
in ``doc/coherent_port.rst``.

=====================  ===================================================================
Module                 Function
=====================  ===================================================================
``ehn_dtx``            Routing-table write from the action, one stream register per memory
                       stream, parity, read-done events, one output stage per port.
``ehn_dtx_tbl``        Routing table: one entry per tracker entry; one write port, N_MEM
                       clear ports, N_MEM lookup ports.
``ehn_dtx_port``       One DAT link: round-robin arbiter over the streams with a per-line
                       lock, registered output stage.
=====================  ===================================================================

Signal prefixes: ``dtx_`` (unit), ``s1_`` (stream register, inside ``g_strm``), ``ent_``
(table entry), ``prt_`` (port stage); ``_q`` / ``_d`` a register and its next value.

Configuration
-------------

=============  ===============================================================================
Parameter      Meaning
=============  ===============================================================================
``N_CCP``      coherent ports, 1 to 16: one DAT link and output stage each
``N_MEM``      memory read-data streams, 1, 2 or 4
``TRK_DEPTH``  tracker entries, power of 2 from 8 to 128: routing-table entries; the hid sent
               is the entry index, zero-extended to ``CCP_HID_W``
=============  ===============================================================================

All are checked at elaboration. No run-time configuration.

Ports
-----

=========================  ======  =============================================================
Signal                     Dir     Meaning
=========================  ======  =============================================================
``clk``, ``rst_n``         in      core clock, active-low asynchronous reset
``act_valid_i``,           in      protocol-engine action (event, no ready): entry, requester,
``act_trk_i`` ..                   txnid, data source, speculative read issued, memory read
``act_ack_cnt_i``                  needed, response kind, grant, ack count
``md_*``                   in/out  memory read data, one valid/ready stream per memory port:
                                   entry, beat, 256 data bits, poison
``rd_done_valid_o``,       out     per stream, a registered pulse when a read's last beat has
``rd_done_trk_o``                  left the stream register (routed or dropped)
``ccp_hdat_*``             out/in  home-to-client DAT link of every port, registered
=========================  ======  =============================================================

Routing table
-------------

One entry per tracker entry, written only by actions whose lookup has memory data coming
(``act_valid_i`` with ``act_spec_rd_i`` or ``act_mem_rd_i``); other actions leave the table
alone. The entry becomes:

- ROUTE when ``act_data_src_i`` is ``DSRC_MEM`` and ``act_rsp_i`` is ``RSPK_DATA``, the
  requester is a coherent port (``SRC_IO_B`` clear) and ``act_src_i[3:0]`` < N_CCP; it records
  the destination port ``act_src_i[3:0]``, ``act_txnid_i``, ``act_grant_i`` and
  ``act_ack_cnt_i`` (18 bits);
- DROP otherwise: a speculative read whose data is not wanted (owner data, no data, or an
  error, uncorrectable or full-set outcome).

The entry returns to empty (undecided) when the read's last beat (beat ``EHN_BEATS-1``) leaves
the stream register. A write is visible to lookups from the next cycle. State per entry: two
reset flops (decided, route) and 18 data flops with a write enable (soc-cluster: 2,560 flops).

An entry holds the decision of one memory read at a time. The tracker guarantees it: an entry
has at most one memory read whose data is outstanding, and the entry is reallocated (and so
written again) only after its ``rd_done``. A write to an entry whose read is still returning
would reroute that read's remaining beats; it is not detected here.

Pipelining and Latency
----------------------

Per stream ``m``:

- Cycle ``c`` (md handshake): ``md_trk`` looks its entry up (a TRK_DEPTH:1 select: 7 mux levels
  for 128 entries), the destination port is decoded to one-hot and the four data parity bits
  are computed; all are registered with the beat into the stream register.
- Cycle ``c+1``: the stream register offers a ROUTE beat to its port's arbiter; the control
  parity is computed from the registered fields in parallel. A granted beat is loaded into the
  port's output register; a DROP beat leaves without an arbiter.
- Cycle ``c+2``: ``ccp_hdat_valid`` for the beat.

From the md handshake to DAT valid is **2 cycles** with a free link; the R beat to md
handshake count is the memory interface's (see its page) and adds to it. ``rd_done_valid``
pulses in ``c+2`` for a read whose last beat was taken in ``c``. Throughput: one beat per cycle
per stream and one beat per cycle per port; all ports run in parallel.

Depth, as measured: Yosys ``synth -flatten`` then ``abc -g`` with a generic gate set and
``ltp -noff`` on soc-cluster (N_CCP 8, N_MEM 2, TRK_DEPTH 128) gives a longest path of 13 cells
(stream register valid, arbiter, take, last-beat clear, table entry); about 18,700 cells and
5,470 flops. Not timed in the ASAP7 flow.

Parity is even and generated here: ``dpar[i]`` = XOR of ``data[64i+63:64i]``, computed on the
md beat; ``cpar`` = XOR of {opcode (DATH_DATA), txnid, hid, grant, ack_cnt, beat, poison, err
(0)}, computed in the stream register stage from the values that are sent.

Ordering and Stalls
-------------------

- Undecided data waits: ``md_ready_o[m]`` is low while the entry of the beat at the head of
  stream ``m`` is undecided (its action has not arrived yet), or while the stream register is
  full and its beat does not leave in this cycle. The memory interface holds the beat.
- A DROP beat is consumed without waiting for any port.
- Per destination port, a round-robin arbiter (``ehn_rr_arb``) over the N_MEM stream registers
  offering a beat to that port. When a line's first beat is taken, the port locks to that
  stream until the line's last beat is taken, so the two beats of a line are contiguous on the
  link (the memory interface delivers a read's beats back to back, beat 0 first). The arbiter's
  priority moves past a stream after its last beat, so fairness is per line.
- Output stage per port: one register, full throughput (``ready`` low on the link holds the
  beat; the next beat is loaded in the cycle the current one is taken).
- A stream register waiting for a busy port holds its stream (head of line); other streams and
  other ports go on.
- ``md_ready_o`` is combinational from ``md_trk_i`` (the lookup) and from ``ccp_hdat_ready_i``
  through the arbiter (about six levels).

Room for later sources
----------------------

No ports beyond the ``ehn_top`` instance are added now. The later sources fit as follows:

- Snoop data forwarded from an owner (the ingress's per-port snoop-data outputs): each becomes
  another requester of every port's arbiter, after the N_MEM streams, with the same per-line
  lock; its destination comes from a second routing record per entry, written by an action
  with ``DSRC_OWNER``, since such an action can also have speculative memory data to drop.
- Atomic results: one more requester of the arbiters, fed by the atomic unit with the entry's
  ROUTE record; memory data for an atomic then goes to the atomic unit instead of the DAT link.
- Data for requesters with ``SRC_IO_B`` set: a routing kind that sends the beats to the I/O
  bridge's read-data input. Until the bridge exists such reads are recorded as DROP (the I/O
  ports accept no request, so none occurs).

Not built yet
-------------

- The sources above.
- Bound checkers for the md streams, the DAT links and the one-hot grants (``dv/assertions/``).

Verification
------------

Run on this unit so far (no unit testbench exists yet; tests are written by others from the
specification):

- Verilator 5.052 ``--lint-only -Wall`` and slang, soc-cluster and edge-pair parameters (and
  N_CCP 16, N_MEM 4, TRK_DEPTH 8): no warnings.
- Yosys 0.69 ``read_slang``, ``hierarchy``, ``proc``, ``check -assert``, no ``$dlatch``: passes
  for both configurations.
- Verible format check with ``lint/verible_format.flags``: passes on the three files.
- A smoke run (Verilator, not committed) with the protocol engine's action connected: a GS1
  read routed to port 3 (txnid, hid, grant E, beats 0 and 1), a GS7 speculative read dropped,
  a beat waiting with ``md_ready`` low until its action arrived, and two streams to one port
  with that port's ready toggling (lines contiguous); parity of every beat checked; five
  read-done pulses.
