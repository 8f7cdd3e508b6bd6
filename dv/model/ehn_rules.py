"""The protocol rule table of doc/protocol.rst ("Rule table"), typed in from the document.

Key: directory mode, requester class, directory state, message, and the requester's
relations H (in the sharer vector), W (named by the owner field of DIR_EM, DIR_O or DIR_F)
and X (another holder exists). Rows are matched in order and the first match applies.
The class and opcode checks of the same section are applied before the rows.

Names used here are the document's: modes 'MESI', 'MOESI', 'MESIF'; directory states
'I', 'S', 'EM', 'O', 'F'; messages 'GetS', 'GetM', 'PutS', 'PutE', 'PutM', 'PutO', 'GetV',
'PutV', 'ATOMIC' and the home-internal 'EVICT' (back-invalidation of a victim line). An
illegal row is answered with the error response RSPH_ERR (the model's answer kind 'ERR'),
and so is a request illegal by class or opcode. Conversion from and to the encodings of dv.env.ehn_defs.D is at the end.
Client behaviour on snoops (same page, "Client behaviour on snoops") is client_on_snoop().
"""

from dataclasses import dataclass

from dv.env.ehn_defs import D

ANY_MODE = frozenset(("MESI", "MOESI", "MESIF"))
ALL_STATES = frozenset(("I", "S", "EM", "O", "F"))
PUT_STAR = frozenset(("PutS", "PutE", "PutM", "PutO"))


@dataclass(frozen=True)
class Rule:
    """One row. Fields not named in a row's actions keep their defaults."""
    name: str
    msgs: frozenset
    modes: frozenset
    states: frozenset
    h: object = None          # None matches anything ('-'), else 0 or 1
    w: object = None
    x: object = None
    illegal: bool = False
    nxt: str = "keep"         # 'keep' or a directory state name
    owner: str = "keep"       # 'keep', 'r', 'none'
    sharers: str = "keep"     # 'keep', '+r', '-r', '=r', 'clr'
    data: str = "none"        # 'mem', 'owner', 'none'
    fwd: str = ""             # '', 'FGS', 'FGM'
    inv: str = ""             # '', 'others', 'others_r' (others and r)
    rsp: str = ""             # 'DATA', 'GRANT', 'PUT_ACK', 'COMP' ('ERR' when illegal)
    grant: str = ""           # with DATA or GRANT: 'E', 'S', 'M', 'F', 'V', 'NONE'
    wr: bool = False          # the request's data is written to memory
    drop: bool = False        # the request's data is dropped
    wb: bool = False          # forwarded data is written to memory when dirty
    cmp: bool = False         # the requester sends COMP_ACK

    def matches(self, mode, state, msg, h, w, x):
        return (msg in self.msgs and mode in self.modes and state in self.states
                and (self.h is None or self.h == h)
                and (self.w is None or self.w == w)
                and (self.x is None or self.x == x))


def _r(name, msgs, modes, states, hwx, **act):
    """Row helper: msgs, modes and states as space-separated names ('any' for all),
    hwx as the document's three columns H W X, e.g. '1 - 0'."""
    def bit(c):
        return None if c == "-" else int(c)
    h, w, x = (bit(c) for c in hwx.split())
    return Rule(
        name=name,
        msgs=PUT_STAR if msgs == "Put*" else frozenset(msgs.split()),
        modes=ANY_MODE if modes == "any" else frozenset(modes.split()),
        states=ALL_STATES if states == "-" else frozenset(states.split()),
        h=h, w=w, x=x, **act)


_ILL = {"illegal": True}
_NOT_MESIF = "MESI MOESI"
_NOT_MOESI = "MESI MESIF"

# Rows exactly in the document's order, grouped as there; 'h w x' as three tokens.
RULES = (
    # GetS (MESI-class)
    _r("GS1", "GetS", "any", "I", "- - -", nxt="EM", owner="r", sharers="=r", data="mem",
       rsp="DATA", grant="E", cmp=True),
    _r("GS2", "GetS", "MESIF", "S", "0 - -", nxt="F", owner="r", sharers="+r", data="mem",
       rsp="DATA", grant="F", cmp=True),
    _r("GS3", "GetS", _NOT_MESIF, "S", "0 - -", nxt="S", sharers="+r", data="mem",
       rsp="DATA", grant="S", cmp=True),
    _r("GS4", "GetS", "any", "S", "1 - -", data="mem", rsp="DATA", grant="S", cmp=True),
    _r("GS5", "GetS", "any", "EM", "- 1 -", **_ILL),
    _r("GS6", "GetS", "MESI", "EM", "- 0 -", nxt="S", owner="none", sharers="+r", fwd="FGS",
       data="owner", rsp="DATA", grant="S", wb=True, cmp=True),
    _r("GS7", "GetS", "MOESI", "EM", "- 0 -", nxt="O", owner="keep", sharers="+r", fwd="FGS",
       data="owner", rsp="DATA", grant="S", cmp=True),
    _r("GS8", "GetS", "MESIF", "EM", "- 0 -", nxt="F", owner="r", sharers="+r", fwd="FGS",
       data="owner", rsp="DATA", grant="F", wb=True, cmp=True),
    _r("GS9", "GetS", "any", "O", "- 1 -", **_ILL),
    _r("GS10", "GetS", "any", "O", "- 0 -", nxt="O", owner="keep", sharers="+r", fwd="FGS",
       data="owner", rsp="DATA", grant="S", cmp=True),
    _r("GS11", "GetS", "any", "F", "- 1 -", **_ILL),
    _r("GS12", "GetS", "any", "F", "1 0 -", data="mem", rsp="DATA", grant="S", cmp=True),
    _r("GS13", "GetS", "any", "F", "0 0 -", nxt="F", owner="r", sharers="+r", fwd="FGS",
       data="owner", rsp="DATA", grant="F", cmp=True),
    # GetM (MESI-class)
    _r("GM1", "GetM", "any", "I", "- - -", nxt="EM", owner="r", sharers="=r", data="mem",
       rsp="DATA", grant="M", cmp=True),
    _r("GM2", "GetM", "any", "S", "- - -", nxt="EM", owner="r", sharers="=r", inv="others",
       data="mem", rsp="DATA", grant="M", cmp=True),
    _r("GM3", "GetM", "any", "F", "- - -", nxt="EM", owner="r", sharers="=r", inv="others",
       data="mem", rsp="DATA", grant="M", cmp=True),
    _r("GM4", "GetM", "any", "EM", "- 1 -", **_ILL),
    _r("GM5", "GetM", "any", "EM", "- 0 -", nxt="EM", owner="r", sharers="=r", fwd="FGM",
       data="owner", rsp="DATA", grant="M", cmp=True),
    _r("GM6", "GetM", "any", "O", "- 1 -", nxt="EM", owner="r", sharers="=r", inv="others",
       data="none", rsp="GRANT", grant="M", cmp=True),
    _r("GM7", "GetM", "any", "O", "- 0 -", nxt="EM", owner="r", sharers="=r", fwd="FGM",
       inv="others", data="owner", rsp="DATA", grant="M", cmp=True),
    # Replacements (MESI-class)
    _r("PS1", "PutS", "any", "S", "1 - 1", nxt="S", sharers="-r", rsp="PUT_ACK"),
    _r("PS2", "PutS", "any", "S", "1 - 0", nxt="I", rsp="PUT_ACK"),
    _r("PS3", "PutS", "any", "F", "1 0 -", nxt="F", sharers="-r", rsp="PUT_ACK"),
    _r("PS4", "PutS", "any", "F", "1 1 1", nxt="S", owner="none", sharers="-r", rsp="PUT_ACK"),
    _r("PS5", "PutS", "any", "F", "1 1 0", nxt="I", rsp="PUT_ACK"),
    _r("PS6", "PutS", "any", "O", "1 0 -", nxt="O", sharers="-r", rsp="PUT_ACK"),
    _r("PE1", "PutE", "any", "EM", "- 1 -", nxt="I", rsp="PUT_ACK"),
    _r("PE2", "PutE", "any", "O", "- 1 1", nxt="S", owner="none", sharers="-r", rsp="PUT_ACK"),
    _r("PE3", "PutE", "any", "O", "- 1 0", nxt="I", rsp="PUT_ACK"),
    _r("PM1", "PutM", "any", "EM", "- 1 -", nxt="I", wr=True, rsp="PUT_ACK"),
    _r("PM2", "PutM", "any", "O", "- 1 1", nxt="S", owner="none", sharers="-r", wr=True,
       rsp="PUT_ACK"),
    _r("PM3", "PutM", "any", "O", "- 1 0", nxt="I", wr=True, rsp="PUT_ACK"),
    _r("PO1", "PutO", "MOESI", "O", "- 1 1", nxt="S", owner="none", sharers="-r", wr=True,
       rsp="PUT_ACK"),
    _r("PO2", "PutO", "MOESI", "O", "- 1 0", nxt="I", wr=True, rsp="PUT_ACK"),
    _r("PI1", "PutO", _NOT_MOESI, "-", "- - -", **_ILL),
    _r("PI2", "PutS", "any", "EM O", "- 1 -", **_ILL),
    _r("PI3", "PutE PutM PutO", "any", "F", "- 1 -", **_ILL),
    _r("PI4", "PutO", "any", "EM", "- 1 -", **_ILL),
    _r("ST1", "Put*", "any", "S F O", "1 0 1", sharers="-r", drop=True, rsp="PUT_ACK"),
    _r("ST2", "Put*", "any", "S F O", "1 0 0", nxt="I", drop=True, rsp="PUT_ACK"),
    _r("ST3", "Put*", "any", "-", "0 - -", drop=True, rsp="PUT_ACK"),
    _r("PI5", "Put*", "any", "-", "1 - -", **_ILL),
    # GetV, PutV and ATOMIC (any class)
    _r("GV1", "GetV", "any", "I S F", "- - -", data="mem", rsp="DATA", grant="V", cmp=True),
    _r("GV2", "GetV", "MOESI", "EM", "- 0 -", nxt="O", owner="keep", fwd="FGS", data="owner",
       rsp="DATA", grant="V", cmp=True),
    _r("GV3", "GetV", _NOT_MOESI, "EM", "- 0 -", nxt="S", owner="none", fwd="FGS",
       data="owner", rsp="DATA", grant="V", wb=True, cmp=True),
    _r("GV4", "GetV", "any", "O", "- 0 -", fwd="FGS", data="owner", rsp="DATA", grant="V",
       cmp=True),
    _r("GV5", "GetV", "any", "EM O", "- 1 -", **_ILL),
    _r("PV1", "PutV", "any", "I", "- - -", nxt="I", wr=True, rsp="COMP"),
    # PV2, PV3: "Inv others and r": a MESI-class holder that sends PutV gives its own copy
    # up too, so no S copy is left that the emptied directory entry does not track
    _r("PV2", "PutV", "any", "S F", "- - -", nxt="I", owner="none", sharers="clr",
       inv="others_r", wr=True, rsp="COMP"),
    _r("PV3", "PutV", "any", "EM O", "- 0 -", nxt="I", owner="none", sharers="clr", fwd="FGM",
       inv="others_r", data="owner", wr=True, rsp="COMP"),
    _r("PV4", "PutV", "any", "EM O", "- 1 -", **_ILL),
    _r("AT1", "ATOMIC", "any", "I", "- - -", nxt="I", data="mem", rsp="DATA", grant="NONE",
       cmp=True),
    _r("AT2", "ATOMIC", "any", "S F", "- - -", nxt="I", owner="none", sharers="clr",
       inv="others_r", data="mem", rsp="DATA", grant="NONE", cmp=True),
    _r("AT3", "ATOMIC", "any", "EM O", "- 0 -", nxt="I", owner="none", sharers="clr",
       fwd="FGM", inv="others_r", data="owner", rsp="DATA", grant="NONE", cmp=True),
    _r("AT4", "ATOMIC", "any", "EM O", "- 1 -", **_ILL),
    # EVICT (home-internal: the requester is a victim entry, never a holder). The document
    # keys EV1 to EV3 on the busy states DIR_BS, DIR_BE and DIR_BO, and EV5 (MESIF) on
    # DIR_BF, the busy form of DIR_F that keeps its forwarder; a busy way keeps the state it
    # was made from, which is what the model's directory holds, so here they are keyed on S
    # and F (EV1 here; EV5 has EV1's actions), EM and O. EV2's "Inv others" reaches nobody for
    # a victim (a DIR_EM line's only holder is its owner). EV4 (nothing to invalidate) sends
    # no snoop at all, so the model sees only the EVICTs of the others; on a line in I it
    # applies EV4.
    _r("EV1", "EVICT", "any", "S F", "- - -", nxt="I", owner="none", sharers="clr",
       inv="others_r"),
    _r("EV2", "EVICT", "any", "EM", "- - -", nxt="I", owner="none", sharers="clr", fwd="FGM",
       inv="others", data="owner", wb=True),
    _r("EV3", "EVICT", "any", "O", "- - -", nxt="I", owner="none", sharers="clr", fwd="FGM",
       inv="others", data="owner", wb=True),
    _r("EV4", "EVICT", "any", "I", "- - -"),
)

# Class and opcode checks applied before the rows.
RULE_CLASS = Rule("CLASS", frozenset(), ANY_MODE, ALL_STATES, illegal=True)
RULE_OPCODE = Rule("OPCODE", frozenset(), ANY_MODE, ALL_STATES, illegal=True)
RC_ILLEGAL = frozenset(("GetS", "GetM", "PutS", "PutE", "PutM", "PutO"))


# key (mode, cls, state, msg, h, w, x) -> the row match() found for it: RULES is a constant
# table, so the first match of a key never changes; a key with no row is not kept (it
# raises each time)
_MATCHED = {}


def match(mode, cls, state, msg, h, w, x):
    """First matching row for the key. cls is 'MESI' or 'RC'; msg None is an illegal opcode."""
    key = (mode, cls, state, msg, h, w, x)
    rule = _MATCHED.get(key)
    if rule is None:
        rule = _match_rows(mode, cls, state, msg, h, w, x)
        _MATCHED[key] = rule
    return rule


def _match_rows(mode, cls, state, msg, h, w, x):
    if msg is None:
        return RULE_OPCODE
    if cls == "RC" and msg in RC_ILLEGAL:
        return RULE_CLASS
    for rule in RULES:
        if rule.matches(mode, state, msg, h, w, x):
            return rule
    raise LookupError(f"no row for {mode} {cls} {state} {msg} H={h} W={w} X={x}")


def relations(state, owner, sharers, r):
    """H, W, X of requester r for a directory entry (doc/protocol.rst, "Rule table")."""
    h = int(r in sharers)
    w = int(state in ("EM", "O", "F") and owner == r)
    x = int(any(p != r for p in sharers))
    return h, w, x


def client_on_snoop(mode, state, snoop):
    """Client behaviour on snoops: (next state, allowed answers) for a client in `state`
    ('I', 'S', 'E', 'M', 'O', 'F') receiving `snoop` ('FGS', 'FGM', 'INV'). An E owner may
    have upgraded to M silently, so it may answer dirty. None: the table has no such entry."""
    to_o = mode == "MOESI"
    if snoop == "FGS":
        if state == "M":
            return ("O" if to_o else "S"), ("SNP_DIRTY",)
        if state == "E":
            return ("O" if to_o else "S"), ("SNP_CLEAN", "SNP_DIRTY")
        if state == "O":
            return "O", ("SNP_DIRTY",)
        if state == "F":
            return "S", ("SNP_CLEAN",)
        return None
    if snoop == "FGM":
        if state in ("M", "O"):
            return "I", ("SNP_DIRTY",)
        if state == "E":
            return "I", ("SNP_CLEAN", "SNP_DIRTY")
        return None
    if snoop == "INV":
        return "I", ("INV_ACK",)
    return None


# ---------------------------------------------------------------------------
# Encodings (from dv.env.ehn_defs.D, never retyped)
# ---------------------------------------------------------------------------
MODE_OF_PROTO = {D.PROTO_MESI: "MESI", D.PROTO_MOESI: "MOESI", D.PROTO_MESIF: "MESIF"}
REQ_NAMES = {D.REQ_GETS: "GetS", D.REQ_GETM: "GetM", D.REQ_PUTS: "PutS", D.REQ_PUTE: "PutE",
             D.REQ_PUTM: "PutM", D.REQ_PUTO: "PutO", D.REQ_GETV: "GetV", D.REQ_PUTV: "PutV",
             D.REQ_ATOMIC: "ATOMIC"}
GRANT_CODES = {"S": D.GRANT_S, "E": D.GRANT_E, "M": D.GRANT_M, "F": D.GRANT_F,
               "V": D.GRANT_V, "NONE": D.GRANT_NONE}
GRANT_NAMES = {v: k for k, v in GRANT_CODES.items()}
DIR_CODES = {"I": D.DIR_I, "S": D.DIR_S, "EM": D.DIR_EM, "O": D.DIR_O, "F": D.DIR_F}
SNP_NAMES = {D.SNP_FWD_GETS: "FGS", D.SNP_FWD_GETM: "FGM", D.SNP_INV: "INV"}
CRSP_NAMES = {D.RSPC_INV_ACK: "INV_ACK", D.RSPC_SNP_ACK: "SNP_ACK",
              D.RSPC_COMP_ACK: "COMP_ACK"}
CDAT_NAMES = {D.DATC_WR_DATA: "WR_DATA", D.DATC_SNP_CLEAN: "SNP_CLEAN",
              D.DATC_SNP_DIRTY: "SNP_DIRTY"}
HRSP_NAMES = {D.RSPH_PUT_ACK: "PUT_ACK", D.RSPH_INV_ACK: "INV_ACK", D.RSPH_RETRY: "RETRY",
              D.RSPH_CREDIT: "CREDIT", D.RSPH_COMP: "COMP", D.RSPH_GRANT: "GRANT",
              D.RSPH_ERR: "ERR"}
DATA_MSGS = frozenset(("PutM", "PutO", "PutV", "ATOMIC"))


def mode_of(proto):
    """HN_MODE.PROTO value to mode name; the reserved value behaves as MESI."""
    return MODE_OF_PROTO.get(proto, "MESI")


def class_of(cls):
    return "RC" if cls == D.CLASS_RC else "MESI"
