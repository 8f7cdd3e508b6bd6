Protocol
========

One protocol engine serves MESI, MOESI and MESIF directory modes (HN_MODE.PROTO) and two client
classes (HN_PORTCFGn.CLASS): MESI-class clients, whose states follow the directory mode, and
release-consistency (RC) clients, which hold only V and I lines and are not tracked. The I/O
bridge issues its reads and writes as an RC client. The engine and the reference model both
implement the rule table below; neither is derived from the other.

HN_MODE.PROTO is changed only while HN_CTRL.EN is 0 and no client holds a line.

Abstract tuples
---------------

Every client state, directory state and message is labelled with the tuple
<permission, data state, coherence> of the reference document (SYNAPSE: Decoupling Protocol,
Topology, and Policy for Automated Synthesis of Coherence Controllers, Section V-A):
permission None, Rd, Wr or RdWr; data NP (not present, or no data carried), clean or dirty;
coherence co or nco. Encodings ``ABS_*`` are in ``rtl/include/ehn_defs.vh``.

Client states:

=====  ===========================  ================================================
State  Tuple                        Held by
=====  ===========================  ================================================
I      <None, NP, co>               MESI-class, all modes
S      <Rd, clean, co>              MESI-class, all modes
E      <RdWr, clean, co>            MESI-class, all modes (silent upgrade to M)
M      <RdWr, dirty, co>            MESI-class, all modes
O      <Rd, dirty, co>              MESI-class, MOESI
F      <Rd, clean, co>              MESI-class, MESIF (the sharer that forwards)
V      <RdWr, dirty, nco>           RC (as in the reference document's RCC example)
I      <None, NP, nco>              RC
=====  ===========================  ================================================

Directory states (one per snoop-filter way):

=======  ===========================  ==============================================
State    Tuple of the home's view     Meaning
=======  ===========================  ==============================================
DIR_I    <None, NP, co>               no client holds the line; the way is empty
DIR_S    <Rd, clean, co>              sharers only; memory is current
DIR_EM   <RdWr, dirty, co>            one owner in E or M; memory may be stale
DIR_O    <Rd, dirty, co>              owner (``owner``) with dirty data, and sharers
DIR_F    <Rd, clean, co>              sharers; ``owner`` is the forwarder
DIR_BS   <Rd, clean, co>              busy: chosen as a back-invalidation victim, was
                                      DIR_S; ``sharers`` are the holders
DIR_BE   <RdWr, dirty, co>            busy: victim, was DIR_EM; ``owner`` is the owner
DIR_BO   <Rd, dirty, co>              busy: victim, was DIR_O; ``owner`` and ``sharers``
                                      (MESI and MOESI modes)
DIR_BF   <Rd, clean, co>              busy: victim, was DIR_F; ``owner`` is the
                                      forwarder, ``sharers`` the holders (MESIF mode)
=======  ===========================  ==============================================

The busy states (codes 5, 6 and 7) mark a way whose line is being evicted
(Back-invalidation below). Code 7 is DIR_BO in MESI and MOESI and DIR_BF in MESIF: DIR_O
exists only outside MESIF and DIR_F only in MESIF, so one code serves both, and HN_MODE.PROTO
(which changes only while no client holds a line) tells them apart. A busy way keeps the
victim's tag, owner and sharers, and its state code keeps every distinction the rows make
(a MESIF forwarder included); it hits like any valid way, it is never offered as empty and
never chosen as a victim again. Not every code exists in every mode: DIR_O (3) only in MOESI,
DIR_F (4) only in MESIF, code 7 as DIR_BO only in MOESI and as DIR_BF only in MESIF (MESI has no
code 7). A way that holds a code its mode lacks is a corrupt state (DIR_STATE) and is recovered
as Directory errors says, like a way whose state word does not decode.

Messages (requests as received at the home; snoops as received at a client):

==========  ===========================  ====================================
Message     Tuple                        Note
==========  ===========================  ====================================
GetS        <Rd, NP, co>                 demand read
GetM        <RdWr, NP, co>               demand write
PutS        <Rd, NP, co>                 gives up read permission
PutE        <RdWr, clean, co>            gives up E, no data carried
PutM        <Wr, dirty, co>              dirty replacement, as in Section V-A
PutO        <Rd, dirty, co>              gives up O with its data
GetV        <Rd, NP, nco>                untracked read
PutV        <Wr, dirty, co>              RC release, as the reference's PutR
ATOMIC      <RdWr, NP, nco>              performed at the home
EVICT       <None, NP, co>               home-internal: back-invalidation of a
                                         victim line (never on the REQ link)
RmvI        <None, NP, co>               home-internal: a port leaves the line
                                         (error completion repair)
RmvS        <Rd, clean, co>              home-internal: a port keeps the line in S
                                         (error completion repair)
Fwd-GetS    <Rd, NP, co>                 owner keeps read permission
Fwd-GetM    <RdWr, NP, co>               owner gives up all
Inv         <None, NP, co>               sharer gives up all
Inv-Ack     <None, NP, co>
SNP data    <None, clean|dirty, co>      forwarded line
==========  ===========================  ====================================

Rule table
----------

Key: directory mode, requester class, directory state of the line (DIR_I on a snoop-filter
miss), message, and three relations of the requester ``r`` to the entry:

- ``H``: ``r`` is in the sharer vector (a holder);
- ``W``: the state has an owner field (DIR_EM, DIR_O, DIR_F) and it names ``r``;
- ``X``: some holder other than ``r`` exists.

``-`` matches anything. Rows are matched in order; the first match applies. Actions:
next state; owner (``keep``, ``r``, ``none``); sharers (``keep``, ``+r``, ``-r``, ``=r``
only r, ``clr``); data source (``mem``, ``owner``, ``none``); forward to the owner
(``FGS`` Fwd-GetS, ``FGM`` Fwd-GetM); Inv to ``others`` (holders other than ``r`` and other
than the forwarded owner) or ``others and r`` (every holder, ``r`` included, other than the
forwarded owner); what the requester receives (DATA with grant, GRANT, PUT_ACK,
COMP); ``wr`` the request's data is written to memory (with ``owner`` data: merged over the
owner's line); ``drop`` the request's data is dropped; ``wb`` forwarded data is written to memory
when dirty; ``cmp`` the requester sends COMP_ACK. The ack count given to a requester with DATA or
GRANT is the number of Inv sent; the home relays each Inv-Ack. For COMP and for ATOMIC the home
collects the Inv-Acks itself and the count given is 0.

A miss that must allocate a way (next state not DIR_I) in a set with no empty way does not
apply its row: it starts a back-invalidation or waits (Back-invalidation below). The illegal
rows set ``act_err``, leave the directory unchanged, send no snoop and answer the requester
with the error response RSPH_ERR (carrying its txnid; hid, grant and ack count zero; no
COMP_ACK follows); the data of a PutM, PutO, PutV or ATOMIC that is answered so is released
unwritten (``act_wd_drop``).

A busy way (DIR_BS, DIR_BE, DIR_BO, DIR_BF) is seen by every message other than EVICT as the
state it was made from (DIR_BS as DIR_S, DIR_BE as DIR_EM, DIR_BO as DIR_O, DIR_BF as DIR_F
with its forwarder); the matching row applies, and a next state other than DIR_I is stored as
its busy form (DIR_S as DIR_BS, DIR_EM as DIR_BE, DIR_O as DIR_BO, DIR_F as DIR_BF), so the
way stays busy until the EVICT of its line. Only the EVICT rows match a busy state directly.

GetS (MESI-class)

====  ======  ======  =====  ==========================================================
Row   Mode    State   H W X  Actions
====  ======  ======  =====  ==========================================================
GS1   any     I       - - -  EM, owner r, =r; mem; DATA E; cmp
GS2   MESIF   S       0 - -  F, owner r, +r; mem; DATA F; cmp
GS3   other   S       0 - -  S, +r; mem; DATA S; cmp
GS4   any     S       1 - -  keep; mem; DATA S; cmp
GS5   any     EM      - 1 -  illegal
GS6   MESI    EM      - 0 -  S, owner none, +r; FGS; owner; DATA S; wb; cmp
GS7   MOESI   EM      - 0 -  O, owner keep, +r; FGS; owner; DATA S; cmp
GS8   MESIF   EM      - 0 -  F, owner r, +r; FGS; owner; DATA F; wb; cmp
GS9   any     O       - 1 -  illegal
GS10  any     O       - 0 -  O, keep, +r; FGS; owner; DATA S; cmp
GS11  any     F       - 1 -  illegal
GS12  any     F       1 0 -  keep; mem; DATA S; cmp
GS13  any     F       0 0 -  F, owner r, +r; FGS; owner; DATA F; cmp
====  ======  ======  =====  ==========================================================

GetM (MESI-class)

====  ======  ======  =====  ==========================================================
Row   Mode    State   H W X  Actions
====  ======  ======  =====  ==========================================================
GM1   any     I       - - -  EM, owner r, =r; mem; DATA M; cmp
GM2   any     S       - - -  EM, owner r, =r; Inv others; mem; DATA M; cmp
GM3   any     F       - - -  EM, owner r, =r; Inv others; mem; DATA M; cmp
GM4   any     EM      - 1 -  illegal
GM5   any     EM      - 0 -  EM, owner r, =r; FGM; owner; DATA M; cmp
GM6   any     O       - 1 -  EM, owner r, =r; Inv others; none; GRANT M; cmp
GM7   any     O       - 0 -  EM, owner r, =r; FGM; Inv others; owner; DATA M; cmp
====  ======  ======  =====  ==========================================================

Replacements (MESI-class)

====  ======  =======  ======  =====  ======================================================
Row   Mode    Message  State   H W X  Actions
====  ======  =======  ======  =====  ======================================================
PS1   any     PutS     S       1 - 1  S, -r; PUT_ACK
PS2   any     PutS     S       1 - 0  I; PUT_ACK
PS3   any     PutS     F       1 0 -  F, -r; PUT_ACK
PS4   any     PutS     F       1 1 1  S, owner none, -r; PUT_ACK
PS5   any     PutS     F       1 1 0  I; PUT_ACK
PS6   any     PutS     O       1 0 -  O, -r; PUT_ACK
PE1   any     PutE     EM      - 1 -  I; PUT_ACK
PE2   any     PutE     O       - 1 1  S, owner none, -r; PUT_ACK
PE3   any     PutE     O       - 1 0  I; PUT_ACK
PM1   any     PutM     EM      - 1 -  I; wr; PUT_ACK
PM2   any     PutM     O       - 1 1  S, owner none, -r; wr; PUT_ACK
PM3   any     PutM     O       - 1 0  I; wr; PUT_ACK
PO1   MOESI   PutO     O       - 1 1  S, owner none, -r; wr; PUT_ACK
PO2   MOESI   PutO     O       - 1 0  I; wr; PUT_ACK
PI1   other   PutO     -       - - -  illegal  (no O state in MESI and MESIF)
PI2   any     PutS     EM,O    - 1 -  illegal  (the owner gives up with PutE, PutM, PutO)
PI3   any     PutE,    F       - 1 -  illegal  (the forwarder holds a clean shared copy)
              PutM,
              PutO
PI4   any     PutO     EM      - 1 -  illegal  (the owner of EM gives up with PutE or PutM)
ST1   any     Put*     S,F,O   1 0 1  keep, -r; drop; PUT_ACK  (stale Put from a holder)
ST2   any     Put*     S,F,O   1 0 0  I; drop; PUT_ACK
ST3   any     Put*     -       0 - -  keep; drop; PUT_ACK  (stale Put from a non-holder)
PI5   any     Put*     -       1 - -  illegal  (a holder's Put that no row above allows)
====  ======  =======  ======  =====  ======================================================

``Put*`` is any of PutS, PutE, PutM, PutO not matched above; ``drop`` applies to PutM and PutO,
which carry data. PI1 "other" is MESI and MESIF. PE2 and PE3 cover a PutE that crossed a
Fwd-GetS in MOESI (the owner moved from E to O with clean data, so memory is current). ST1 and
ST2 cover a Put that crossed a Fwd-GetS in MESI or MESIF (the former owner is now a sharer);
ST3 covers a Put that crossed a Fwd-GetM, an Inv or a back-invalidation (the sender is no
longer a holder). A Put from a client that the directory still records as a holder, in a form
that client cannot legally send from the state the directory records, is illegal (PI1 to PI5):
it is answered with RSPH_ERR and the directory keeps the client as a holder, so no line that
the directory says is owned is dropped on a PUT_ACK.

GetV, PutV and ATOMIC (any class; RC clients and the I/O bridge use only these)

====  ======  =======  ======  =====  ======================================================
Row   Mode    Message  State   H W X  Actions
====  ======  =======  ======  =====  ======================================================
GV1   any     GetV     I,S,F   - - -  keep; mem; DATA V; cmp
GV2   MOESI   GetV     EM      - 0 -  O, owner keep, keep; FGS; owner; DATA V; cmp
GV3   other   GetV     EM      - 0 -  S, owner none, keep; FGS; owner; DATA V; wb; cmp
GV4   any     GetV     O       - 0 -  keep; FGS; owner; DATA V; cmp
GV5   any     GetV     EM,O    - 1 -  illegal
PV1   any     PutV     I       - - -  I; wr; COMP
PV2   any     PutV     S,F     - - -  I, owner none, clr; Inv others and r; wr; COMP
PV3   any     PutV     EM,O    - 0 -  I, owner none, clr; FGM; Inv others and r; owner; wr;
                                      COMP
PV4   any     PutV     EM,O    - 1 -  illegal
AT1   any     ATOMIC   I       - - -  I; mem; DATA none; cmp
AT2   any     ATOMIC   S,F     - - -  I, owner none, clr; Inv others and r; mem; DATA none;
                                      cmp
AT3   any     ATOMIC   EM,O    - 0 -  I, owner none, clr; FGM; Inv others and r; owner;
                                      DATA none; cmp
AT4   any     ATOMIC   EM,O    - 1 -  illegal
====  ======  =======  ======  =====  ======================================================

PV2 and PV3 invalidate the requester too when it is a holder: a MESI-class client that sends
PutV while it holds the line in S or F (the bytes it writes change the line) has that copy
invalidated like every other holder, so the directory, which clears the sharers, never loses
track of a copy. The client answers the Inv with its PutV outstanding (Client behaviour on
snoops: a Put outstanding) and must read the line again; its Inv-Ack is collected by the home
(COMP carries no ack count). An RC requester and an I/O port are never holders, so for them
the rows are unchanged.

In PV3 the owner's dirty line (``owner``) is written to memory and the PutV's bytes over it;
for a PutV of the I/O bridge that writes all 64 bytes, direct transfer drops the owner's line
instead (the row is the same; ``doc/units/direct_transfer.rst``, forwarded-data routing).

EVICT (home-internal; the requester is the victim entry, never a holder, so H = W = 0)

====  ======  =======  ======  =====  ======================================================
Row   Mode    Message  State   H W X  Actions
====  ======  =======  ======  =====  ======================================================
EV1   any     EVICT    BS      - - -  I; Inv others and r; none
EV2   any     EVICT    BE      - - -  I; FGM; Inv others; none; wb
EV3   MESI,   EVICT    BO      - - -  I; FGM; Inv others; none; wb
      MOESI
EV5   MESIF   EVICT    BF      - - -  I; Inv others and r; none
EV4   any     EVICT    I,S,EM, - - -  keep; none  (the way was emptied or refilled by a request
                       O,F            ahead of the EVICT: nothing to invalidate)
====  ======  =======  ======  =====  ======================================================

The EVICT rows send no response (the home collects the Inv-Acks and the recalled line itself):
``FGM`` with no DATA to a requester is a recall, the owner's SNP_DIRTY line is written to
memory (``wb``) and a SNP_CLEAN line dropped. EV1, EV2, EV3 and EV5 empty the way in the same
update. EV5 invalidates the forwarder like every other holder (a clean copy: no recall). The
``Inv others`` of EV2 reaches nobody for a victim (a DIR_EM line has only its owner as holder).
A recovery way (DIR_BE whose owner is not among its sharers, written only by the
directory-error recovery) never reaches the EVICT rows: the engine handles its EVICT before the
table (Directory errors, Recovery recall).

Class and opcode checks, applied before the rows: an RC-class requester sending GetS, GetM,
PutS, PutE, PutM or PutO and an opcode 9 to 12 are illegal (``act_err``). A lookup of a
set that has a way that is not good (recoverable or tag-lost) is handled before all of them
(Directory errors below). The
opcodes of EVICT (15), RmvI (14) and RmvS (13) are illegal on the REQ link and answered
RSPH_ERR by the ingress; inside the home EVICT is issued only by the tracker's victim
entries, RmvI and RmvS only by the tracker's error completion (Error completion repair). A busy state met by a message other than EVICT
never reaches the table (it is matched as the state it was made from); the generator's
exhaustive key check covers those keys with an illegal row (BSY).

Error completion repair
-----------------------

A snoop or memory timeout answers a Get RSPH_ERR only when the line its answer needs was to
come from what timed out: memory's line at a memory timeout (a row with data ``mem``), the
forward target's line at a snoop timeout (a row with ``FGS`` or ``FGM``), in either case not
yet committed to the requester (``doc/units/safety.rst``, Timeouts; ``doc/units/tracker.rst``,
Error completion). A row whose answer needs neither is answered as the row gives it: a
speculative read it does not use may time out, and a silent sharer's Inv-Ack is relayed as
given. A GetS or GetM whose row recorded the requester (as owner, forwarder or sharer) and
that a timeout so answers RSPH_ERR would leave the directory naming a client that does not
hold the line: GS1 to GS4, GS12 and GM1 to GM3 at a memory timeout of their read, GS6, GS7,
GS8, GS10, GS13, GM5 and GM7 at a snoop timeout of the forward. The client keeps the line
as it held it before the request (``doc/coherent_port.rst``, Error response). After such an
answer the tracker entry, instead of freeing, looks up its line again, once per port to take
out, with a home-internal message whose ``r`` is the port named in the lookup's txnid field,
and no one is answered:

1. The requester: RmvS when the request was a GetM and the requester was a holder when the row
   was applied (H = 1: a GetM from S keeps S), else RmvI.
2. After a snoop timeout of a forward whose line never reached the requester (GetS, GetM or
   GetV, any class), the forward's target, which did not answer: RmvI. Its line is lost
   (written to memory poisoned when it was dirty, ``doc/units/safety.rst``, Timeouts), so a
   later read is served from memory.

====  ======  =======  ======  =====  ======================================================
Row   Mode    Message  State   H W X  Actions
====  ======  =======  ======  =====  ======================================================
RI1   any     RmvI     S       1 - 1  S, -r; none
RI2   any     RmvI     S       1 - 0  I; none
RI3   any     RmvI     F       1 0 -  F, -r; none
RI4   any     RmvI     F       - 1 1  S, owner none, -r; none
RI5   any     RmvI     F       - 1 0  I; none
RI6   any     RmvI     EM      - 1 -  I; none
RI7   any     RmvI     O       1 0 -  O, -r; none
RI8   any     RmvI     O       - 1 1  S, owner none, -r; none
RI9   any     RmvI     O       - 1 0  I; none
RI10  any     RmvI     -       - - -  keep; none  (r holds nothing here)
RS1   any     RmvS     EM      - 1 -  S, =r; none
RS2   any     RmvS     -       - - -  keep; none
====  ======  =======  ======  =====  ======================================================

Class "any" for all rows (the requester's class field is the entry's). RmvI is a silent Put
of r's recorded state: its rows are those of PutS, PutE and PutM without an answer or data.
RmvS follows GM2, GM3 and GM7 only (DIR_EM, owner r, sharers only r). So, for example: after
GS1 or GM1 and a memory timeout the line is DIR_I again; after GM5 (DIR_EM of a silent owner)
step 1 makes it DIR_I and step 2 finds no holder; after GS6, GS7 or GS8 both steps leave
DIR_I; after GS10 and GS13 the other sharers stay (DIR_S); after GM7 from S the requester
stays the one sharer (DIR_S). The repair looks up through the normal lookup path: a directory
error or a set fence on the way is handled as for any lookup (Directory errors; an RSPK_ERR
answer of a repair is sent to no one), and the busy-state and full-set rules apply (its rows
never allocate a way). GM6 (GRANT, data none) records its requester but needs no line: no
timeout answers it RSPH_ERR (its speculative read is not used; a silent sharer's Inv-Ack is
relayed as given), so the directory's DIR_EM with owner ``r`` is the client's M and its later
PutM or PutE meets PM1 or PE1. The Put, GetV, PutV and ATOMIC rows record no requester, so
they have no requester step.

Back-invalidation
-----------------

The snoop filter is inclusive: a line that no way can take must push another line of its set
out first, and that line's holders must give it up before the directory forgets them.

1. Victim choice. A lookup that misses in a set with no empty way gets the set's victim way in
   ``rs_way`` with ``rs_vic_ok``: the tree pseudo-LRU way if it is eligible, otherwise the
   lowest eligible way (specified for the next revision, not built: the next pseudo-LRU choice
   among the eligible ways, the walk from the root following each node's bit unless the half it
   points at holds no eligible way; the snoop filter's unit bench still checks the lowest
   eligible way, so the two change together). Eligible: valid (state not DIR_I), not busy, not poisoned, not the way
   of a same-set result one or two lookups ahead (its update is not yet in this row), and not
   holding the line of a same-set lookup one or two lookups behind (accepted in the two cycles
   after this one). ``rs_busy_any`` reports a busy way in the set.
2. Eviction. A miss whose row allocates, with no empty way, ``rs_vic_ok``, a free victim
   entry and no busy way in the set (``rs_busy_any`` low: one way of a set is emptied at a
   time, so a waiter that meets a set whose way is already being emptied waits for it and does
   not evict another line): the update marks the victim way busy (DIR_S becomes DIR_BS, DIR_EM DIR_BE, DIR_O
   DIR_BO, DIR_F DIR_BF; tag, owner and sharers kept) and the action carries ``act_evict``. The
   requester's row is not applied: it waits for a way of its set to become empty
   (``act_wait`` = WAIT_SET) and its speculative memory read is dropped (direct transfer
   routes the data nowhere; the re-lookup asks for a new read).
3. Victim entry. The tracker keeps ``TRK_VIC_RES`` entries for victims only
   (``doc/units/tracker.rst``). The snoop filter reports the evicted line (``ev_line``) one
   cycle after the update; the tracker enters an EVICT request for it into a victim entry
   through the normal allocation path, ahead of new requests: its line is compared with every
   entry (address CAM), so it waits in the line's chain behind any older entry of the line, and
   every later request for the line waits behind it.
4. EVICT lookup. When the victim entry is its chain's head, its lookup meets rows EV1 to EV4:
   the way is emptied (a way-free event of its set) and Inv goes to every holder and a recall
   (Fwd-GetM, no requester) to a DIR_BE or DIR_BO owner, all with the victim entry as hid. The
   entry frees when the snoop unit has every Inv-Ack and the recalled line is written to memory
   (or dropped if clean); requests waiting in its chain are then looked up and miss.
5. Waiting. A miss that cannot evict records one of three waits: WAIT_SET (the set has a busy
   way, or this lookup started an eviction) until an event of its set; WAIT_VIC (an eligible
   victim but no free victim entry) until a victim entry is free; WAIT_NOW (no eligible way
   only because of the one- or two-ahead/behind exclusions, or a way of the set was emptied by
   one of the two previous updates, which this lookup's row does not show) looks up again at
   once. A waiting entry issues no lookup.
6. One waiter per event. Waiters are served oldest first: the oldest age class of the
   tracker's entries (``doc/units/tracker.rst``, Age classes), the lowest index within a class.

   - An update that empties a way of a set (a way-free event) wakes the oldest WAIT_SET entry of
     that set, not every one.
   - The woken entry passes the turn on: when its next action is not a WAIT_SET or WAIT_NOW wait
     (it took the way, hit, was answered, or now waits for a victim entry), that action is an
     event of the set too and wakes the next oldest WAIT_SET entry of the set. So the waiters of
     a set look up one at a time and none is left without an event: each either takes the way
     the event left or, finding the set full with no busy way, evicts for itself.
   - WAIT_VIC entries are woken one at a time, the oldest first, while a victim entry is free
     and no entry woken for a victim entry is still between its wake and its action.
   - Each event costs one lookup, not one per waiter. Woken lookups and new requests take the
     lookup slot in turn: after a woken lookup has taken the slot while a new request (or an
     EVICT request) was offered, the next lookup is the new request's, so a new request waits
     for at most one woken lookup, and woken lookups still get at least every second slot.
   - Not bounded in this revision: WAIT_NOW. A lookup that meets a way emptied by one of the two
     previous updates looks up again at once, and when new requests of the set keep taking the
     emptied ways first it can do so again and again (it takes at most every second lookup slot,
     as above, so it does not stop the other requests).

Ordering and the cycle-exact window. Cycle 0 is the acceptance of the evicting lookup P in the
snoop filter, so its result is in cycle 3 and its update and action in cycle 4, and the
evicted line V is reported to the tracker in cycle 5; the EVICT request's T1 is in cycle 6 at
the earliest. A lookup C of V accepted in cycle 1 or 2 reads the row before P's update: V is
then not eligible as P's victim (rule 1), so no such C exists for an evicted V. A lookup of V
accepted in cycles 3 to T1 - 1 reads the busy way (forwarded from P's update or read from the
row) and is in the CAM before the EVICT's T1, so it is ahead of the EVICT in V's chain; so is
an entry of V that was already in the tracker when P chose V (a GetS awaiting its COMP_ACK,
and the requests parked behind it). Such a request is served from the busy way as from the
state the way was made from, with every field of that state: the busy code keeps the MESIF
forwarder (DIR_BF), so a GetS in this window meets GS13 (Fwd-GetS to the forwarder, the
requester becomes the forwarder) and never GS2 as if the line were DIR_S, and no two clients
hold F. The EVICT that follows invalidates whatever holders it leaves. A lookup of V accepted
after the EVICT's T1 finds the EVICT in the CAM and waits in its chain. No two active entries
of V exist at any time.

Why a request in this window is served rather than made to wait for the victim: it is ahead of
the EVICT in V's chain, and the EVICT looks up only when its predecessors have freed, so a
request that waited for the victim to finish would wait for an entry queued behind itself.

Races with the evicted holders (every crossing is one of these rows):

=============================================  ===================================================
Crossing                                       What happens
=============================================  ===================================================
PutS, PutE or PutM arrives before the EVICT's  ahead of it in the chain: PS*, PE*, PM* on the busy
T1                                             way as on its former state (the way may become
                                               DIR_I; the EVICT then meets EV4)
PutS, PutE or PutM crossing the EVICT's Inv    the client answers the Inv or recall from the state
or recall                                      it had before the Put (``SNP_DIRTY`` for M);
                                               the Put waits behind the EVICT, then misses: ST3
                                               (PUT_ACK, data dropped; memory has the recalled
                                               line)
GetM upgrade from S, the S copy invalidated    the client answers INV_ACK in SM_AD and continues
by the EVICT                                   as IM_AD; the GetM waits behind the EVICT, misses
                                               and meets GM1: DATA M with the whole line
GetS from the evicted sharer while its Inv     the GetS waits behind the EVICT (the client sent it
(or another holder's) is in flight             from I after its INV_ACK), misses and meets GS1
=============================================  ===================================================

Full-rate eviction (specified, not built)
-----------------------------------------

The flow above takes three lookups per evicting miss (the miss, the EVICT, the requester's
second lookup after the way-free event), so a stream of evicting misses runs at about a third of
a lookup per cycle. This revision does not build the following; it is the specification the
next eviction path is built and tested against. Where it differs from Back-invalidation above,
it replaces it.

1. Result. A miss in a set with no empty way and an eligible victim carries the victim way's
   contents beside ``rs_way``: ``rs_vic_tag``, ``rs_vic_state``, ``rs_vic_owner`` and
   ``rs_vic_sharers`` (an AND-OR select by the victim's one-hot way, in parallel with the hit
   select at L2).
2. Update. The requester's row is applied as on an empty way: its line, next state, owner and
   sharers are written into the victim's way in the same update, and the PLRU is touched. No
   way is marked busy; the victim's line leaves the directory in that update.
3. Victim entry. In the action's cycle the tracker takes a free victim entry (its index is
   chosen one cycle ahead from the registered free vector of the ``TRK_VIC_RES`` entries, so an
   action never waits for it), writes the victim's line into it and makes it visible to the
   address CAM from the next cycle; it never looks up. Its snoops come from the carried state
   by the EVICT row of the state's busy form (EV1: Inv to every holder; EV2: recall Fwd-GetM to
   the owner; EV3: recall and Inv to the other holders; EV5: Inv to every holder, the forwarder
   included), with the victim entry as hid, in the same action as the requester's row. A row
   on DIR_I sends no snoop, so one snoop set per action still suffices; the snoop unit's
   reservation counts the victim's set. The home collects the answers itself; a recalled
   SNP_DIRTY line is written to memory, a SNP_CLEAN one dropped; the entry then frees and wakes
   the entries parked behind it.
4. Victim choice excludes every line that has an entry in the tracker. A way whose line has an
   active entry (a GetS waiting for its COMP_ACK, a GetM collecting acks, a Put writing) or
   parked entries must not be evicted: its snoops would reach a client with a GetS outstanding,
   and a parked entry of the line would look up, miss and install the line afresh while the old
   holders still have it. In the result cycle the tracker compares the victim's line with the
   line of every valid entry (a second CAM search); with a match the engine does not evict and
   the requester waits for a free of a tracker entry of its set (as WAIT_SET, on the tracker's
   free events) and looks up once more.
5. Lookups of the victim line close behind. A lookup of the victim line accepted one or two
   cycles after the evicting lookup is excluded by the victim choice (Back-invalidation, rule
   1). A request of the victim line that enters the tracker in the result or the action cycle
   is not yet seen by the victim entry's CAM entry: its T2 compares its line with the victim
   lines of the two newest actions (registered in the tracker) and parks it behind that victim
   entry as behind a chain tail, and its lookup is killed, so it never misses and installs the
   line while the Inv or recall is in flight.
6. Races (the rows of Back-invalidation, Races, with the victim entry in place of the EVICT):
   a PutS, PutE or PutM from an evicted holder that crosses the Inv or recall waits behind the
   victim entry and then misses (ST3: PUT_ACK, data dropped; memory has the recalled line); a
   GetM upgrade from S whose S copy is invalidated is answered as a GetM from I (the client's
   SM_AD becomes IM_AD; GM1, DATA M with the whole line); a GetS from the evicted sharer sent
   after its INV_ACK waits and meets GS1.
7. Directory errors: the recovery of Directory errors is kept; its recovery way is then the
   only busy state (DIR_BE whose owner is not among its sharers), and its victim entry works
   as there.
8. State codes. With no eviction victim marked busy, codes 5 and 7 are unused and 6 only as a
   recovery way; a way read with an unused code is a corrupt state (DIR_STATE, Directory
   errors).
9. Rate. Each evicting miss takes one lookup; a stream of them runs at one lookup per cycle
   while a victim entry is free, and is bounded by ``TRK_VIC_RES`` victims in flight over the
   victim's snoop round trip.

Directory errors
----------------

Every way of the snoop filter is stored as two SECDED code words (doc/units/snoop_filter.rst,
Entry and row layout): the tag word {valid, tag}, which says whether the way holds a line and
which, and the state word {state, owner, sharers}. Recovery needs only the tag word: with it
the home knows which line lost its directory state and can take that line back from every
client that may hold it. A lookup classifies every way of its set:

- good: both words decode (a single-bit error is corrected), the valid bit agrees with the
  state (valid exactly when the state is not DIR_I) and the state code exists in the mode;
- recoverable: the tag word decodes, and the state word does not (an uncorrectable error,
  fault SF_UNCORR), or it decodes to a code the mode lacks or that disagrees with the valid
  bit (fault DIR_STATE). Its line is known: the way's own tag and the set;
- tag-lost: the tag word does not decode (fault DIR_TAG, fatal at reset). Which line the way
  held is unknown, so any line of the set that misses could be that line.

Only good ways hit, are offered as empty or chosen as victims. The protocol engine handles a
lookup whose set has a way that is not good before the rule table, in this order:

1. Recovery of the lowest recoverable way, unless one of the two previous actions recovered a
   way of this set (its update is not in this lookup's row: the lookup looks up again at
   once, ``act_sf_full`` with WAIT_NOW, and its data stays in its slot). The recovery acts
   on the way's own line, never on the requester's, and takes this result's update:

   - valid bit 0 (the way held no line): the way is written empty with clean code words (a
     way-free event of the set); no snoop;
   - valid bit 1, with a victim entry free (as for an eviction) and at least one MESI-class
     port (HN_PORTCFGn.CLASS): the way is written as a recovery way of its own line: state
     DIR_BE, owner the lowest MESI-class port, sharers every other MESI-class port (the
     owner not among them, which no eviction victim has: a victim's DIR_BE has its owner as
     the only sharer). The way's line is reported to the tracker (``ev_line``) and a victim
     entry is claimed (``act_evict``), as for an eviction;
   - valid bit 1 and no MESI-class port: written empty (RC ports hold no tracked line);
   - valid bit 1 and no victim entry free: not recovered now; the next lookup of the set
     tries again.

   When the recovery takes the update, the requester is not served in this action: it looks
   up again at once (WAIT_NOW), and its next lookup sees the recovered way. The exception is
   a requester whose line is the recoverable way's line (its tag): it is answered RSPH_ERR
   (below), whether or not the recovery could start, and never served from a way it cannot
   vouch for.
2. Recovery way hit by a request (any message but the victim entry's EVICT): answered
   RSPH_ERR, nothing else changes. Only requests accepted between the recovery's update and
   the victim entry's allocation can meet it; later ones wait in the line's chain behind the
   victim entry.
3. Set fence: a lookup whose set has a tag-lost way and that hits no good way is answered
   RSPH_ERR, no row applied, no update, no snoop; it cannot be told apart from the lost
   line. A lookup that hits a good way of such a set is served by the rule table as in any
   set; a miss of an EVICT (EV4) is applied as usual. The fence lasts until software clears
   the way (doc/units/snoop_filter.rst, Set fence and software clear): the holders of the
   lost line are unknown to the home, which is why DIR_TAG is fatal at reset.

Answers with RSPH_ERR in 1 to 3 carry the txnid (hid, grant and ack count zero, no COMP_ACK
follows), I/O requesters included; a victim entry's EVICT is never answered. Data of a request
so answered: for 1 and 2 (the line is being recalled) the data of a PutM, PutO or PutV is
released unwritten: the sender keeps the line as it held it (doc/coherent_port.rst, Error
response) and the recovery's recall takes it. For 3 the data of a PutM, PutO or PutV is written
to memory poisoned (``act_mem_wr`` with ``act_wr_poison``; the RSPH_ERR waits for that write
like a PUT_ACK), since no recall will come; an ATOMIC's operand is released unwritten.

Recovery recall (the victim entry of a recovery way). Its EVICT hits the recovery way (DIR_BE
whose owner is not among its sharers) and, before the rule table:

- sends a recall (Fwd-GetM, no requester, victim entry as hid) to the owner field's port;
  a SNP_DIRTY answer is written to memory, a SNP_CLEAN or SNP_ACK answer needs nothing;
- with sharers left: writes the way DIR_BE with owner the lowest remaining sharer and that
  port removed from the sharers, and the victim entry looks up again once its snoop and
  write-back are done (``act_again``; doc/units/tracker.rst); it stays in the line's chain,
  so no request of the line is served in between;
- with no sharers left: writes the way DIR_I (a way-free event) and the victim entry frees
  as after EV2.

So every MESI-class port is recalled in turn, one round trip each: at most one client can hold
the line dirty (M or O), and its data reaches memory; every other copy is dropped (E: clean
data, S and F: SNP_ACK, no data). A request of the line that waited in the chain then misses
and is served from memory. A port that is isolated answers nothing (its snoop counts as
answered, doc/units/safety.rst, Port isolation); a port that stops answering is ended by the
snoop timeout as for any recall.

Report. A recovery action raises the directory fault event: ``act_uncorr`` with
``act_dir_state`` (1: the way's state code was corrupt, DIR_STATE; 0: its state word did not
decode, SF_UNCORR), the set (``act_line``'s set), the way (``act_uncorr_way``) and the way's
own line (``act_dir_line``), with the requester's port and tracker entry. The snoop filter
raises DIR_TAG itself, with the set and the way (``flt_dir_tag``, doc/units/snoop_filter.rst),
for every lookup result and every completed scrub that reads a tag-lost way.

Ordering. Recovery of a way of set s in action t is not in the rows of the lookups of s one and
two behind it; those look up again (above). The recovery way is written in the same update as
its report; a request of its line accepted before the victim entry is allocated meets rule 2, a
later one waits in the chain. The victim entry's own relooks read the row of its last update
(they come after its snoops are done, many cycles later). An injected flip (HN_ERRINJ SF_DBL,
``doc/units/safety.rst``, Error injection) is in one lookup's read only: a lookup of the same
set one or two behind reads the stored row, is served from it, and no recovery follows
(SF_UNCORR is still logged).

What a client sees: a Put answered RSPH_ERR leaves the line as the client held it; the
recovery's recall then takes it like any recall (Client behaviour on snoops). A client in S, F
or I that receives the recovery's Fwd-GetM answers SNP_ACK and ends in I.

Client behaviour on snoops
--------------------------

The client agents and the reference model implement these; the home relies on them.

==========  ==============  ======================================================
Snoop       Client state    Client action
==========  ==============  ======================================================
Fwd-GetS    M               MESI, MESIF: to S; MOESI: to O. SNP_DIRTY.
Fwd-GetS    E               MESI, MESIF: to S; MOESI: to O. SNP_CLEAN.
Fwd-GetS    O               stays O; SNP_DIRTY.
Fwd-GetS    F               to S; SNP_CLEAN.
Fwd-GetM    M, O            to I; SNP_DIRTY.
Fwd-GetM    E               to I; SNP_CLEAN.
Inv         S, F            to I; INV_ACK.
any         Put outstanding answers from the state it had before the Put (the line's
                            data is kept until PUT_ACK): Fwd-GetS as above (the Put
                            later meets ST1, ST2 or PM2/PM3), Fwd-GetM and Inv end
                            in I (the Put later meets ST3).
Inv         I, or a GetM    INV_ACK; a GetM from S continues as from I (SM_AD to
            outstanding     IM_AD): the DATA that follows is the whole line.
Fwd-GetM    M, O, E, with   a recall of a victim (no requester): answered as every
(recall)    or without a    Fwd-GetM (M, O: SNP_DIRTY; E: SNP_CLEAN; to I); the
            Put outstanding home writes a SNP_DIRTY line to memory. The client does
                            not need to tell a recall from a forward.
Inv         S, F, with or   a back-invalidation: as every Inv (to I, INV_ACK).
(victim)    without a Put
            outstanding
Fwd-GetM    M, O, E         directory-error recovery (the holders were unknown): as
(recovery)                  every recall (M, O: SNP_DIRTY; E: SNP_CLEAN; to I).
Fwd-GetM    S, F, I         directory-error recovery: to I; SNP_ACK, no data (a
(recovery)                  clean shared copy is dropped).
==========  ==============  ======================================================

A client never receives a snoop for a line on which it has a GetS outstanding: the home sends
snoops for a line only from the line's serialized chain head, and a GetS's entry stays active
until its COMP_ACK.

In MOESI an owner in E that receives Fwd-GetS moves to O although its data is clean; it then
replaces the line with PutO and its data.
