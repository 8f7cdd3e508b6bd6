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
aop           4              far-atomic operation (ATOMIC only, else 0): AOP_ADD (0)
                             to AOP_UMAX (9); 10 to 15 are illegal (ERR)
asize         1              ASIZE_32 or ASIZE_64 (ATOMIC only, else 0)
crd           1              ``ccp_req_crd_i``: the request is sent with a credit (a
                             resend after RSPH_CREDIT, section "Retry and credit");
                             0 otherwise
par           1              covers {opcode, txnid, addr, aop, asize, crd}, crd the
                             least significant bit of the covered vector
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
opcode        3              RSPH_PUT_ACK .. RSPH_ERR
txnid         6              the requester's transaction ID (CREDIT: 0)
hid           7              home ID (GRANT: to return in COMP_ACK); else 0
grant         3              GRANT: state granted; RETRY and CREDIT: credit class
                             (CRD_GET = 0, CRD_PUT = 1); else 0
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
err           1              always 0 (a request that fails is answered RSPH_ERR)
dpar          4              dpar[i] covers data[64*i+63:64*i]
cpar          1              covers {opcode, txnid, hid, grant, ack_cnt, beat, poison,
                             err}
============  =============  =========================================================

DAT, client to home: ``ccp_cdat_*``

============  =============  =========================================================
valid, ready  1, 1
opcode        2              DATC_WR_DATA, DATC_SNP_CLEAN, DATC_SNP_DIRTY
id            7              WR_DATA: the request's txnid in bits [5:0], bit 6 zero
                             (section "Write data"); SNP_*: the snoop's hid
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
RETRY              hrsp    request not taken (no tracker entry for it); the client keeps it
                           and resends it with a credit
CREDIT             hrsp    one credit of a class: the client resends its oldest retried
                           request of that class, with ``crd`` = 1
ERR                hrsp    request failed (RSPH_ERR): dropped at ingress, illegal in the
                           line's directory state, uncorrectable directory error, and later
                           timeouts and isolation; closes the request, no COMP_ACK follows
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

Retry and credit (tracker entries taken)::

   client P                        home
     |--GetS A (txnid 5, crd 0)----->|   no entry for P's request: not admitted
     |<--RETRY txnid 5, class GET----|   P keeps GetS A outstanding (retried)
     |--PutE B (txnid 6, crd 0)----->|   P has a retried request waiting: retried too
     |<--RETRY txnid 6, class PUT----|
     |            ...                |   entries free
     |<--CREDIT class PUT------------|   an entry is counted as P's
     |--PutE B (txnid 6, crd 1)----->|   always admitted
     |<--CREDIT class GET------------|
     |--GetS A (txnid 5, crd 1)----->|   always admitted
     |<--DATA E----------------------|
     |--COMP_ACK-------------------->|

Request dropped at ingress (bad REQ parity, illegal opcode, ATOMIC with an illegal aop, credit
misuse)::

   client            home
     |--PutM (txnid 9, bad parity)-->|   taken, not admitted, fault reported for the port
     |--WR_DATA id 9 x2------------->|   discarded when the request reaches the queue head
     |<--ERR txnid 9-----------------|   closes txnid 9; its write-data count is returned

Retry and credit
----------------

The home has TRK_DEPTH tracker entries; some are kept for victim lines (``doc/units/tracker.rst``)
and the rest hold requests. When a request finds no entry it may take, the home answers RETRY
instead of stalling REQ, so one port's requests never hold up another port's. The home's rules
(the accounting is in ``doc/units/ingress.rst``):

- Each port has a number of reserved entries that only its requests (or credits) take, so no
  port starves. A shared pool serves every port; the last entries of the pool are kept for
  Put-class requests (PutS, PutE, PutM, PutO, PutV), which complete without waiting for another
  client, so a tracker full of Gets that wait for a silent client still takes Puts.
- Credit classes: CRD_GET (0) covers a Get-class request (GetS, GetM, GetV, ATOMIC), CRD_PUT (1)
  a Put-class request. RETRY carries the class of the request it retries in its ``grant``
  field; CREDIT carries the class it grants.
- A request is retried when its port's reserved entries are all taken and the pool has no entry
  for its class, or when its port already has retried requests that have not yet received a
  credit (so a port's retried requests are not overtaken by its own newer ones). The home
  retries only at the head of the port's request queue, in arrival order.
- When an entry can be counted for a port with retried requests, the home sends that port one
  CREDIT (Put class first, then Get class; ports in weighted round-robin order with the
  HN_PORTCFGn.WEIGHT weights). A credit granted and not yet used counts as a taken entry.
- A request sent with ``crd`` = 1 and a credit of its class outstanding is always admitted; it
  uses the credit. A request with ``crd`` = 1 and no credit of its class outstanding is
  illegal: dropped, answered ERR, FLT_CCP_ILLEGAL for the port.

The client's rules:

- On RETRY the request stays outstanding (its txnid and its line stay in use, ordering rule 6).
  A request with data is sent again with its data: the home discards the data of a retried
  request, and the request no longer counts against the ``CCP_WD_SLOTS`` limit from the RETRY
  until it is resent.
- On CREDIT of class c, the client resends its oldest retried request of class c, unchanged
  (opcode, txnid, address, atomic fields) and with ``crd`` = 1, followed by its data if it has
  any (once ordering rule 5 allows it). A client that receives a CREDIT of a class with no
  retried request of that class outstanding has a fault of the home; it reports it.
- The client may send new requests at any time; they may be retried too.
- Credits are never returned: every credit is used by one resend, within the credit window.
  A credit of port n not used within the window is reclaimed by the home (CCP_TMO for the
  port): the window is between 2P and 3P cycles, P = HN_TMO_ING.PERIOD (reset value 1024), of
  time in which the port's queue of ingress responses (RETRY, CREDIT, ERR) is empty and the
  port uses none of its credits (``doc/units/ingress.rst``, Recovery). A resend whose credit
  was reclaimed arrives with ``crd`` = 1 and no credit: it is answered ERR like any credit
  misuse. A client that resends within a few hundred cycles of each CREDIT never meets the
  window.
- A client that has been reset has lost its retried requests; software recovers the port by
  isolation and release (``doc/units/safety.rst``, Leaving isolation), which also clears the
  port's ingress, before the client sends again, so that the home holds no request, retried
  request, credit or line for it. The soft reset HN_PORTRST alone clears only the port's
  ingress state.

A credited request dropped at ingress for bad parity or an illegal opcode still uses its
credit when a credit of the class its received opcode names is outstanding; it is answered ERR
like any dropped request and the entry counted for it is given back.

Error response
--------------

RSPH_ERR (opcode 6) answers a request the home cannot serve, with the request's txnid (hid,
grant and ack count zero), and closes it: the client sends no COMP_ACK, frees the txnid and
the line, and counts a request with data as no longer outstanding (ordering rule 5). No
INV_ACK with the txnid follows it (ordering rule 10): every Inv-Ack that the home relays for
the request is on the RSP link before its ERR, and an Inv-Ack that arrives from a sharer after
the home has decided on the ERR is not relayed. The home sends it for:

- a request dropped at ingress: bad REQ parity (the txnid is the one received; when the
  corrupt field was the txnid, the client receives an ERR for a txnid it does not expect and
  reports it, and its own request is never answered: the parity fault has been logged for the
  port and the safety manager isolates the port), an illegal opcode (9 to 15), an ATOMIC
  whose aop is 10 to 15 or whose address is not aligned to its size (``addr[1:0]`` zero for
  ASIZE_32, ``addr[2:0]`` zero for ASIZE_64; FLT_CCP_ILLEGAL for the port; its two WR_DATA
  beats are taken and discarded, and the atomic is never executed), or a credited request
  without a credit (also a resend after its credit was reclaimed);
- a request with data whose line has not arrived within the pairing bound (between 2P and 3P
  cycles, P = HN_TMO_ING.PERIOD, counted while the port's DAT link offers nothing), and a
  line whose request has not arrived within the same bound (counted while the port's request
  queue is empty and its REQ link offers nothing; answered with the line's id, and only when
  its beat 0 passed its control parity, so never to an id the home did not see intact):
  CCP_TMO for the port, the line discarded;
- a request still in the port's ingress queue when the port is isolated or soft-reset (its
  line, if any, discarded);
- a request illegal in the line's directory state or that met an uncorrectable directory error
  (``doc/protocol.rst``; the tracker answers it, after the request's data if any was taken);
- request, snoop and memory timeouts and port isolation of requests the tracker holds
  (``doc/units/safety.rst``).

The home sends ERR for a request with data only after its data has been taken (and discarded),
except when the data has not arrived within the pairing bound or the port is cleared; a line
that arrives after that is discarded as a line without a request.

A Get answered RSPH_ERR leaves the line as the client held it (a GetM from S keeps S). A snoop
or memory timeout answers a Get RSPH_ERR only when the line its answer needs was to come from
what timed out (memory's line, the forward target's line); otherwise the Get is answered as
its row gives it (a GetM from O is granted M whatever its speculative read or a silent
sharer does). After a timeout's RSPH_ERR the home's directory agrees with the client: it names
the requester as it held the line before the request (``doc/protocol.rst``, Error completion
repair), and a silent owner whose line was lost is no longer named.

Port clear (isolation or soft reset): the ingress retires every request still queued for the
port with ERR, discards its lines (without an answer), reclaims its credits and forgets its
retried requests; under the soft reset the port's REQ link is not ready until that is done
(at most about a dozen cycles while the client takes its RSP link). HN_CRD_STATUS bit n reads
0 once the port holds no credit and no retried request.

Write data
----------

WR_DATA pairs with its request by transaction, not by order alone:

- Both beats of a line carry ``id`` = {0, txnid} of the request message they belong to.
- The home pairs the request with data at the head of its port's request queue with the oldest
  complete line of that port. Ordering rule 5 makes that line the request's own; the home
  compares the line's id with the request's txnid. A line whose id differs belongs to no
  request the home holds (its request, earlier in the client's order, was dropped or is
  corrupt): it is discarded and FLT_CCP_ILLEGAL is reported for the port; the request waits
  for its own line.
- The line of a request dropped at ingress, or of a retried request, is discarded when the
  request reaches the queue head (paired like any other, then released instead of written).
- A WR_DATA beat 0 with id bit 6 set, a beat 1 whose id differs from its beat 0, a beat out of
  order (beat 0 while beat 1 is due, beat 1 with no line open) or a beat 0 when all of the
  port's line slots are busy is discarded and reported (FLT_CCP_ILLEGAL for the port); a line
  that has begun keeps waiting for its own beat 1, at most for the pairing bound (then its
  slot is freed, CCP_TMO).
- A request that failed its parity check has an untrusted txnid: it is paired with the port's
  oldest complete line by order alone, and that line is discarded with it.
- The client sends a request's WR_DATA within the pairing bound of the request (and the request
  within the bound of its data); either one left waiting longer is retired (Error response).

Ordering rules
--------------

1. The SNP link to a client is ordered: the home sends snoops to one client in the order it
   serialized their transactions, so an Inv is delivered before any later forward.
2. A client answers snoops in the order received on each of its links (crsp, cdat); answers on
   the two links may pass each other. Its answers never wait for its own requests to be taken
   or answered; the home always accepts them.
3. A client accepts hrsp and hdat without waiting for any of its own requests; it may stall
   them only for a bounded time. A client that stalls hrsp holds up only its own responses
   (each port has its own response queues).
4. The home stalls REQ only while the port's request queue is full or HN_CTRL.EN = 0; a request
   for which the tracker has no entry is answered RETRY.
5. WR_DATA beats are sent in the order of the request messages (first sends and credited
   resends) they belong to. A client has at most ``CCP_WD_SLOTS`` (4) requests with data
   (PutM, PutO, PutV, ATOMIC) outstanding; one counts from its REQ until its PUT_ACK, COMP,
   DATA, RETRY or ERR has arrived.
6. A client has at most one request per line outstanding (a retried request is outstanding)
   and sends COMP_ACK only after DATA or GRANT and all ``ack_cnt`` INV_ACKs.
7. The home blocks a line from the request's serialization until its transaction completes: the
   COMP_ACK for GetS, GetM, GetV and ATOMIC; the write reaching the write-back buffer for PutM,
   PutO and PutV; the PUT_ACK for PutS and PutE.
8. A Put from a client that the directory does not list in the matching role is stale: it is
   acknowledged with PUT_ACK and its data, if any, is dropped.
9. Every request message is answered exactly once: DATA or GRANT, PUT_ACK, COMP, ERR, or RETRY.
   A retried request is answered again when it is resent with its credit.
10. The home sends no INV_ACK with a request's txnid after the ERR that closed the request,
    whatever made the answer ERR (a timeout, the isolation, the directory): Inv-Acks relayed
    for the request come before its ERR on the RSP link and later ones are dropped. So every
    INV_ACK that follows a request on the RSP link, up to the next request with the same
    txnid, belongs to that request, and after an ERR the client may reuse the txnid at once.

Outstanding requests: up to 64 per client (``txnid``), retried ones included; the home holds at
most the tracker's request entries in total and answers RETRY beyond them.

Encodings
---------

The values of every code carried on the links (field widths as in Links). The localparams of
``rtl/include/ehn_defs.vh`` carry the same names and values; the testbench keeps its own copy
of this table and checks the include file against it.

REQ ``opcode`` (4 bits); 9 to 15 are illegal on the link (ERR):

===========  =====  ===========  =====  ===========  =====
Name         Value  Name         Value  Name         Value
===========  =====  ===========  =====  ===========  =====
REQ_GETS     0      REQ_PUTE     3      REQ_GETV     6
REQ_GETM     1      REQ_PUTM     4      REQ_PUTV     7
REQ_PUTS     2      REQ_PUTO     5      REQ_ATOMIC   8
===========  =====  ===========  =====  ===========  =====

SNP ``opcode`` (2 bits); 3 is illegal: SNP_FWD_GETS 0, SNP_FWD_GETM 1, SNP_INV 2.

RSP home to client ``opcode`` (3 bits); 7 is illegal:

=============  =====  =============  =====  =============  =====
Name           Value  Name           Value  Name           Value
=============  =====  =============  =====  =============  =====
RSPH_PUT_ACK   0      RSPH_CREDIT    3      RSPH_ERR       6
RSPH_INV_ACK   1      RSPH_COMP      4
RSPH_RETRY     2      RSPH_GRANT     5
=============  =====  =============  =====  =============  =====

Credit class in the ``grant`` field of RETRY and CREDIT: CRD_GET 0, CRD_PUT 1.

RSP client to home ``opcode`` (3 bits); 3 to 7 are illegal: RSPC_INV_ACK 0, RSPC_SNP_ACK 1,
RSPC_COMP_ACK 2.

DAT home to client ``opcode`` (2 bits): DATH_DATA 0. DAT client to home ``opcode`` (2 bits);
3 is illegal: DATC_WR_DATA 0, DATC_SNP_CLEAN 1, DATC_SNP_DIRTY 2.

``grant`` of DATA and GRANT (3 bits): GRANT_S 0, GRANT_E 1, GRANT_M 2, GRANT_F 3, GRANT_V 4,
GRANT_NONE 5 (value only, not cached); 6 and 7 are not sent.

REQ ``aop`` (4 bits); 10 to 15 are illegal (ERR):

===========  =====  ===========  =====  ===========  =====
Name         Value  Name         Value  Name         Value
===========  =====  ===========  =====  ===========  =====
AOP_ADD      0      AOP_SWAP     4      AOP_UMIN     8
AOP_AND      1      AOP_CAS      5      AOP_UMAX     9
AOP_OR       2      AOP_SMIN     6
AOP_XOR      3      AOP_SMAX     7
===========  =====  ===========  =====  ===========  =====

REQ ``asize`` (1 bit): ASIZE_32 0, ASIZE_64 1.
