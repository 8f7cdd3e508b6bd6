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
=======  ===========================  ==============================================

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
than the forwarded owner); what the requester receives (DATA with grant, GRANT, PUT_ACK,
COMP); ``wr`` the request's data is written to memory (with ``owner`` data: merged over the
owner's line); ``drop`` the request's data is dropped; ``wb`` forwarded data is written to memory
when dirty; ``cmp`` the requester sends COMP_ACK. The ack count given to a requester with DATA or
GRANT is the number of Inv sent; the home relays each Inv-Ack. For COMP and for ATOMIC the home
collects the Inv-Acks itself and the count given is 0.

A miss that must allocate a way (next state not DIR_I) in a set with no empty way needs a
back-invalidation first (``act_sf_full``; not yet implemented). The illegal rows set ``act_err``,
leave the directory unchanged and send nothing.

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
PO1   any     PutO     O       - 1 1  S, owner none, -r; wr; PUT_ACK
PO2   any     PutO     O       - 1 0  I; wr; PUT_ACK
PO3   any     PutO     EM      - 1 -  I; wr; PUT_ACK
ST1   any     Put*     S,F,O   1 0 1  keep, -r; drop; PUT_ACK  (stale Put from a holder)
ST2   any     Put*     S,F,O   1 0 0  I; drop; PUT_ACK
ST3   any     Put*     -       - - -  keep; drop; PUT_ACK  (stale Put from a non-holder)
====  ======  =======  ======  =====  ======================================================

``Put*`` is any of PutS, PutE, PutM, PutO not matched above; ``drop`` applies to PutM and PutO,
which carry data. PE2 and PE3 cover a PutE that crossed a Fwd-GetS in MOESI (the owner moved
from E to O with clean data, so memory is current). ST1 and ST2 cover a Put that crossed a Fwd-GetS in MESI or MESIF (the
former owner is now a sharer); ST3 covers a Put that crossed a Fwd-GetM or an Inv.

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
PV2   any     PutV     S,F     - - -  I, owner none, clr; Inv others; wr; COMP
PV3   any     PutV     EM,O    - 0 -  I, owner none, clr; FGM; Inv others; owner; wr; COMP
PV4   any     PutV     EM,O    - 1 -  illegal
AT1   any     ATOMIC   I       - - -  I; mem; DATA none; cmp
AT2   any     ATOMIC   S,F     - - -  I, owner none, clr; Inv others and r; mem; DATA none;
                                      cmp
AT3   any     ATOMIC   EM,O    - 0 -  I, owner none, clr; FGM; Inv others; owner; DATA none;
                                      cmp
AT4   any     ATOMIC   EM,O    - 1 -  illegal
====  ======  =======  ======  =====  ======================================================

Class and opcode checks, applied before the rows: an RC-class requester sending GetS, GetM,
PutS, PutE, PutM or PutO, an opcode 9 to 15, a directory state 5 to 7 and a lookup with an
uncorrectable error are illegal (``act_err``; ``act_uncorr`` for the last).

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
==========  ==============  ======================================================

In MOESI an owner in E that receives Fwd-GetS moves to O although its data is clean; it then
replaces the line with PutO and its data.
