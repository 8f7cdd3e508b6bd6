Coherent port
=============

Each of the N_CCP coherent ports connects one caching client. A port has four channels
(request, snoop, response, data); response and data exist in both directions, so a port has six
valid/ready links. Names below are the ``ehn_top`` port names; every signal is a vector over
ports, port ``n`` at bits ``[n*W +: W]``. Widths and encodings are localparams in
``rtl/include/ehn_defs.vh``.

Handshake rules (all links)
---------------------------

- A transfer happens on a rising ``clk`` edge with ``valid`` and ``ready`` both high.
- ``valid`` does not depend on ``ready``; once high, ``valid`` and the payload stay unchanged
  until the transfer.
- ``ready`` may depend on ``valid``.
- Parity is even: each parity bit equals the XOR of the bits it covers, so the covered bits and
  the parity bit hold an even number of ones. The receiver checks parity on every transfer.

Links
-----

REQ, client to home: ``ccp_req_*``

============  =============  =========================================================
Field         Width          Meaning
============  =============  =========================================================
valid, ready  1, 1
opcode        4              REQ_GETS .. REQ_ATOMIC
txnid         6              requester's transaction ID, unique among its outstanding
                             requests
addr          PA_W           byte address; line requests use bits [PA_W-1:6]
aop           4              far-atomic operation (ATOMIC only, else 0)
asize         1              ASIZE_32 or ASIZE_64 (ATOMIC only, else 0)
par           1              covers {opcode, txnid, addr, aop, asize}
============  =============  =========================================================

SNP, home to client: ``ccp_snp_*``

============  =============  =========================================================
valid, ready  1, 1
opcode        2              SNP_FWD_GETS, SNP_FWD_GETM, SNP_INV
hid           7              home ID (tracker entry) to return in the answer
addr          PA_W           line address, bits [5:0] zero
par           1              covers {opcode, hid, addr}
============  =============  =========================================================

RSP, home to client: ``ccp_hrsp_*``

============  =============  =========================================================
valid, ready  1, 1
opcode        3              RSPH_PUT_ACK .. RSPH_GRANT
txnid         6              the requester's transaction ID
hid           7              home ID (GRANT: to return in COMP_ACK)
grant         3              GRANT: state granted; else 0
ack_cnt       5              GRANT: Inv-Acks to wait for; else 0
par           1              covers {opcode, txnid, hid, grant, ack_cnt}
============  =============  =========================================================

RSP, client to home: ``ccp_crsp_*``

============  =============  =========================================================
valid, ready  1, 1
opcode        3              RSPC_INV_ACK, RSPC_SNP_ACK, RSPC_COMP_ACK
hid           7              home ID from the snoop, DATA or GRANT answered
par           1              covers {opcode, hid}
============  =============  =========================================================

DAT, home to client: ``ccp_hdat_*``

============  =============  =========================================================
valid, ready  1, 1
opcode        2              DATH_DATA
txnid         6              the requester's transaction ID
hid           7              home ID to return in COMP_ACK
grant         3              state the requester installs (GRANT_NONE: value only)
ack_cnt       5              Inv-Acks the requester waits for before COMP_ACK
beat          1              beat index; beat 0 (bytes 0-31) first, beats contiguous
data          256
poison        1              the beat's data is corrupt (memory error or poisoned
                             source); the client must not consume it as good data
err           1              the request failed (isolation); data is meaningless
dpar          4              dpar[i] covers data[64*i+63:64*i]
cpar          1              covers {opcode, txnid, hid, grant, ack_cnt, beat, poison,
                             err}
============  =============  =========================================================

DAT, client to home: ``ccp_cdat_*``

============  =============  =========================================================
valid, ready  1, 1
opcode        2              DATC_WR_DATA, DATC_SNP_CLEAN, DATC_SNP_DIRTY
id            7              WR_DATA: the request's txnid in bits [5:0];
                             SNP_*: the snoop's hid
beat          1              beat index, beat 0 first, beats contiguous
data          256
be            32             byte enables (WR_DATA of PUTV and ATOMIC; all ones
                             otherwise)
poison        1              the beat's data is corrupt
dpar          4              as on DAT home to client
cpar          1              covers {opcode, id, beat, be, poison}
============  =============  =========================================================

Messages
--------

The message set is the directory protocol of the reference document (SYNAPSE: Decoupling
Protocol, Topology, and Policy for Automated Synthesis of Coherence Controllers, Section II-A
and Fig. 1): GetS, GetM, PutS, PutE, PutM, PutO, Fwd-GetS, Fwd-GetM, Inv and Inv-Ack, with the
home's Put-Ack, the data message carrying the ack count, and the requester's completion.
Ermine-HN adds: GetV and PutV (release-consistency clients and the I/O bridge), ATOMIC, GRANT
(permission without data), COMP, RETRY and CREDIT, SNP_ACK, and the poison and error bits.
Abstract tuples of every message and state are in ``doc/protocol.rst``.

=================  ======  ===================================================================
Message            Link    Use
=================  ======  ===================================================================
GetS               REQ     read; home grants S, E or F (DATA)
GetM               REQ     read for ownership; home grants M (DATA or GRANT)
PutS               REQ     replacement of S or F; answered PUT_ACK
PutE               REQ     replacement of E, no data; answered PUT_ACK
PutM               REQ     replacement of M; two WR_DATA beats follow on DAT; PUT_ACK
PutO               REQ     replacement of O (MOESI); two WR_DATA beats; PUT_ACK
GetV               REQ     untracked read (RC acquire refill); DATA with GRANT_V
PutV               REQ     masked write (RC release of dirty bytes); two WR_DATA beats with
                           byte enables; COMP
ATOMIC             REQ     far atomic; two WR_DATA beats: the operand at the address's byte
                           lanes of beat ``addr[5]``; for CAS the compare value there and the
                           swap value at the same lanes of the other beat; DATA (GRANT_NONE)
                           returns the old line
Fwd-GetS           SNP     owner (or MESIF forwarder) supplies data and keeps a read copy
Fwd-GetM           SNP     owner supplies data and invalidates
Inv                SNP     sharer invalidates and answers INV_ACK
INV_ACK            crsp    answer to Inv
SNP_ACK            crsp    answer to a forward that found the line already given up
                           (the client's Put crossed the forward); no data
COMP_ACK           crsp    requester's completion after DATA or GRANT and all Inv-Acks
SNP_CLEAN/DIRTY    cdat    two beats answering a forward
WR_DATA            cdat    two beats of a request's data
PUT_ACK            hrsp    replacement complete
INV_ACK            hrsp    an Inv-Ack relayed to the requester (txnid), one per ack counted
GRANT              hrsp    permission without data (owner upgrade), with ack count
COMP               hrsp    PutV complete
RETRY, CREDIT      hrsp    request not taken; later one credit to resend it (not yet
                           implemented: the ingress holds requests instead)
DATA               hdat    two beats for a request, with grant and ack count
=================  ======  ===================================================================

Flows
-----

Read miss (GetS, directory I)::

   client            home               memory
     |--GetS--------->|                    |
     |                |--AR--------------->|   (speculative, before the lookup result)
     |                |<--R (2 beats)------|
     |<--DATA E,ack0--|                    |   (streamed, not staged)
     |--COMP_ACK----->|   entry freed, line released

Write-back (PutM, directory EM with the requester as owner)::

   client            home               memory
     |--PutM--------->|                    |
     |--WR_DATA x2--->|                    |
     |                |--AW/W------------->|   (line held in the write-back buffer)
     |<--PUT_ACK------|                    |   (once the line is in the buffer)
     |                |<--B----------------|   (buffer entry freed)

Store to a shared line (GetM, directory S with sharers P and Q)::

   requester     home            P           Q
     |--GetM------>|              |           |
     |             |--Inv-------->|           |
     |             |--Inv-------------------->|
     |<--DATA M,ack2              |           |
     |             |<--INV_ACK----|           |
     |<--INV_ACK---|              |           |
     |             |<--INV_ACK----------------|
     |<--INV_ACK---|              |           |
     |--COMP_ACK-->|

Read of an owned line (GetS, directory EM, owner O)::

   requester     home            owner        memory
     |--GetS------>|---AR (speculative, dropped)-->|
     |             |--Fwd-GetS--->|
     |             |<--SNP_DIRTY x2 (or CLEAN)
     |<--DATA------|              |   MESI/MESIF dirty: the home also writes memory
     |--COMP_ACK-->|

Write-back crossing a forward (stale PutM)::

   owner A          home              requester B
     |--PutM+data---->|   (still in A's request queue)
     |                |<--GetM------------|   (serialized first)
     |<--Fwd-GetM-----|
     |--SNP_DIRTY x2->|--DATA M---------->|
     |                |<--COMP_ACK--------|
     |                |  PutM now from a non-owner: stale, data dropped
     |<--PUT_ACK------|

Upgrade with an earlier invalidation (Inv before data)::

   client C (S)     home              client D
     |--GetM--------->|<--GetM------------|   (D serialized first)
     |<--Inv----------|                   |   C: SM_AD -> IM_AD
     |--INV_ACK------>|--DATA M,ack1----->|
     |                |--INV_ACK--------->|
     |                |<--COMP_ACK--------|
     |                |  C's GetM: C is no longer a sharer, D owns the line
     |                |--Fwd-GetM-------->|
     |<--DATA M-------|<--SNP_DIRTY x2----|
     |--COMP_ACK----->|

Release-consistency client: GetV returns DATA with GRANT_V and needs COMP_ACK; PutV carries
the dirty bytes with byte enables and is answered with COMP once the write is in the write-back
buffer. The client self-invalidates its V lines on acquire; the home does not track them.

Ordering rules
--------------

1. The SNP link to a client is ordered: the home sends snoops to one client in the order it
   serialized their transactions, so an Inv is delivered before any later forward.
2. A client answers snoops in the order received. Its answers (crsp, cdat SNP data) never wait
   for its own requests to be taken or answered; the home always accepts them.
3. A client accepts hrsp and hdat without waiting for any of its own requests; it may stall
   them only for a bounded time.
4. REQ may be stalled by the home indefinitely (the tracker full, or HN_CTRL.EN = 0).
5. WR_DATA beats are sent in the order of the requests they belong to. A client has at most
   ``CCP_WD_SLOTS`` (2) requests with data (PutM, PutO, PutV, ATOMIC) outstanding; one counts
   until its PUT_ACK, COMP or DATA has arrived.
6. A client has at most one request per line outstanding and sends COMP_ACK only after DATA or
   GRANT and all ``ack_cnt`` INV_ACKs.
7. The home blocks a line from the request's serialization until its transaction completes: the
   COMP_ACK for GetS, GetM, GetV and ATOMIC; the write reaching the write-back buffer for PutM,
   PutO and PutV; the PUT_ACK for PutS and PutE.
8. A Put from a client that the directory does not list in the matching role is stale: it is
   acknowledged with PUT_ACK and its data, if any, is dropped.
9. Every request is answered exactly once: DATA or GRANT, PUT_ACK, COMP, or (not yet
   implemented) RETRY followed by CREDIT.

Outstanding requests: up to 64 per client (``txnid``); the home holds at most TRK_DEPTH
transactions in total and stalls REQ when full.
