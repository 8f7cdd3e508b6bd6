"""Protocol-engine stand-in for the tracker's unit testbench: the action a real engine gives.

A per-line directory (state, owner, sharers) in MOESI mode and the rows of the rule table of
doc/protocol.rst (GetS, GetM, replacements, GetV, PutV, ATOMIC, stale Puts, the class and opcode
checks) give each looked-up request its action fields (doc/architecture.rst, protocol engine
action). The directory is updated when the action is given: the tracker lets one request per
line be looked up at a time, so this order is the serialization order. act_mem_rd is set when
the data comes from memory and the lookup carried no speculative read (lk_spec_rd_o = 0);
act_spec_rd repeats the lookup's lk_spec_rd_o. A miss that allocates (GetS, GetM to an
untracked line) answers act_sf_full with probability p_sf_full, or when the test forces it,
with nothing else set and act_spec_rd = 0, as the engine does for a full set
(doc/architecture.rst, protocol engine action): the re-lookup's own action decides the read.
The tracker has no act_spec_rd input; the field is kept so that tests can read it.
"""

from dv.env.ehn_defs import D

DIR_I, DIR_S, DIR_EM, DIR_O = D.DIR_I, D.DIR_S, D.DIR_EM, D.DIR_O
DATA_OPS = (D.REQ_PUTM, D.REQ_PUTO, D.REQ_PUTV, D.REQ_ATOMIC)
RC_OPS = (D.REQ_GETV, D.REQ_PUTV, D.REQ_ATOMIC)


class Action:
    __slots__ = ("trk", "data_src", "spec_rd", "mem_rd", "mem_wr", "wd_drop", "rsp", "grant",
                 "ack", "expect_comp", "err", "sf_full", "row")

    def __init__(self, trk):
        self.trk = trk
        self.data_src = D.DSRC_NONE
        self.spec_rd = 0
        self.mem_rd = 0
        self.mem_wr = 0
        self.wd_drop = 0
        self.rsp = D.RSPK_NONE
        self.grant = 0
        self.ack = 0
        self.expect_comp = 0
        self.err = 0
        self.sf_full = 0
        self.row = ""

    def __repr__(self):
        return (f"Action(trk={self.trk} row={self.row} dsrc={self.data_src} "
                f"spec={self.spec_rd} rd={self.mem_rd} "
                f"wr={self.mem_wr} drop={self.wd_drop} rsp={self.rsp} grant={self.grant} "
                f"ack={self.ack} cmp={self.expect_comp} err={self.err} full={self.sf_full})")


class PeModel:
    def __init__(self, rng, p_sf_full=0.0):
        self.rng = rng
        self.p_sf_full = p_sf_full
        self.dir = {}      # line -> [state, owner, set of sharers]
        self.force = {}    # request seq -> list of forced outcomes ("sf_full", "err")

    def reset(self):
        self.dir = {}

    def holder_lines(self, port):
        """Lines whose directory entry lists port (for the traffic generator)."""
        return [ln for ln, d in self.dir.items() if port in d[2]]

    def role(self, port, line):
        d = self.dir.get(line)
        if d is None:
            return "none"
        if d[0] in (DIR_EM, DIR_O) and d[1] == port:
            return "owner"
        return "sharer" if port in d[2] else "none"

    def decide(self, ent, spec_rd):
        req = ent.req
        a = Action(ent.idx)
        a.spec_rd = int(bool(spec_rd))
        forced = self.force.get(req.seq)
        f = forced.pop(0) if forced else None
        r = req.src & 0xF
        st, own, sh = self.dir.get(req.line, [DIR_I, 0, set()])
        sh = set(sh)
        h = r in sh
        w = st in (DIR_EM, DIR_O) and own == r
        x = bool(sh - {r})
        opc = req.opc
        illegal = (opc > D.REQ_ATOMIC or (req.cls == D.CLASS_RC and opc not in RC_OPS)
                   or f == "err")
        if illegal:
            a.err = 1
            a.row = "illegal"
            a.rsp = D.RSPK_ERR
            return a
        new = None      # next directory entry, None: unchanged

        def data(grant, src, cmp=1):
            a.rsp = D.RSPK_DATA
            a.grant = grant
            a.data_src = src
            a.expect_comp = cmp
            if src == D.DSRC_MEM and not spec_rd:
                a.mem_rd = 1

        if opc in (D.REQ_GETS, D.REQ_GETM) and st == DIR_I:
            if f == "sf_full" or (f is None and self.rng.random() < self.p_sf_full):
                a.sf_full = 1
                a.spec_rd = 0
                a.row = "full"
                return a
        if opc == D.REQ_GETS:
            if st == DIR_I:
                new, a.row = [DIR_EM, r, {r}], "GS1"
                data(D.GRANT_E, D.DSRC_MEM)
            elif st == DIR_S:
                new, a.row = [DIR_S, 0, sh | {r}], ("GS4" if h else "GS3")
                data(D.GRANT_S, D.DSRC_MEM)
            elif w:
                a.err, a.row = 1, "GS5"
            else:       # EM (MOESI: owner to O) or O, not the owner
                new, a.row = [DIR_O, own, sh | {r}], ("GS7" if st == DIR_EM else "GS10")
                data(D.GRANT_S, D.DSRC_OWNER)
        elif opc == D.REQ_GETM:
            if st in (DIR_I, DIR_S):
                new, a.row = [DIR_EM, r, {r}], ("GM1" if st == DIR_I else "GM2")
                data(D.GRANT_M, D.DSRC_MEM)
                a.ack = len(sh - {r})
            elif st == DIR_EM and w:
                a.err, a.row = 1, "GM4"
            elif st == DIR_EM:
                new, a.row = [DIR_EM, r, {r}], "GM5"
                data(D.GRANT_M, D.DSRC_OWNER)
            elif w:     # O, the owner upgrades: GRANT without data
                new, a.row = [DIR_EM, r, {r}], "GM6"
                a.rsp, a.grant, a.expect_comp = D.RSPK_GRANT, D.GRANT_M, 1
                a.ack = len(sh - {r})
            else:
                new, a.row = [DIR_EM, r, {r}], "GM7"
                data(D.GRANT_M, D.DSRC_OWNER)
                a.ack = len(sh - {r, own})
        elif opc in (D.REQ_PUTS, D.REQ_PUTE, D.REQ_PUTM, D.REQ_PUTO):
            a.rsp = D.RSPK_PUT_ACK
            wr = 0
            if opc == D.REQ_PUTS and st == DIR_S and h:
                new, a.row = ([DIR_S, 0, sh - {r}] if x else [DIR_I, 0, set()]), "PS1/2"
            elif opc == D.REQ_PUTS and st == DIR_O and h and not w:
                new, a.row = [DIR_O, own, sh - {r}], "PS6"
            elif opc in (D.REQ_PUTE, D.REQ_PUTM, D.REQ_PUTO) and w:
                # PE1-3, PM1-3, PO1-3: the owner leaves; sharers of an O line stay in S
                if st == DIR_O and x:
                    new = [DIR_S, 0, sh - {r}]
                else:
                    new = [DIR_I, 0, set()]
                wr = int(opc != D.REQ_PUTE)
                a.row = {D.REQ_PUTE: "PE", D.REQ_PUTM: "PM", D.REQ_PUTO: "PO"}[opc]
            elif st in (DIR_S, DIR_O) and h and not w:
                new, a.row = ([st, own, sh - {r}] if x else [DIR_I, 0, set()]), "ST1/2"
                a.wd_drop = int(opc in (D.REQ_PUTM, D.REQ_PUTO))
            else:
                a.row = "ST3"
                a.wd_drop = int(opc in (D.REQ_PUTM, D.REQ_PUTO))
            a.mem_wr = wr
        elif opc == D.REQ_GETV:
            if st in (DIR_I, DIR_S):
                a.row = "GV1"
                data(D.GRANT_V, D.DSRC_MEM)
            elif w:
                a.err, a.row = 1, "GV5"
            else:
                new, a.row = [DIR_O, own, sh], ("GV2" if st == DIR_EM else "GV4")
                data(D.GRANT_V, D.DSRC_OWNER)
        elif opc == D.REQ_PUTV:
            if w:
                a.err, a.row = 1, "PV4"
            else:
                new, a.row = [DIR_I, 0, set()], "PV1-3"
                a.rsp, a.mem_wr = D.RSPK_COMP, 1
                if st in (DIR_EM, DIR_O):
                    a.data_src = D.DSRC_OWNER
        else:   # ATOMIC
            if w:
                a.err, a.row = 1, "AT4"
            elif st in (DIR_EM, DIR_O):
                new, a.row = [DIR_I, 0, set()], "AT3"
                data(D.GRANT_NONE, D.DSRC_OWNER)
            else:
                new, a.row = [DIR_I, 0, set()], ("AT1" if st == DIR_I else "AT2")
                data(D.GRANT_NONE, D.DSRC_MEM)
        if a.err:
            a.rsp = D.RSPK_ERR     # an illegal row is answered with the error response
            return a
        if new is not None:
            if new[0] == DIR_I:
                self.dir.pop(req.line, None)
            else:
                self.dir[req.line] = new
        return a
