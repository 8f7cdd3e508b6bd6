"""Set-pressure traffic: up to SF_WAYS lines in each of a few snoop-filter sets.

Placement (doc/units/snoop_filter.rst): the set index is the low SET_W = log2(SF_SETS) bits of
the line address, the tag the bits above it (TAG_W = PA_W - 6 - SET_W). Each chosen set gets
exactly SF_WAYS lines, so that the lines of a set never exceed its ways whatever the timing
(back-invalidation is not built: a miss in a full set would stall). Tags, with T0 even and
TOP the highest tag bit: T0 + k and (T0 ^ TOP) + k for k below SF_WAYS / 2. Lines 2j and 2j+1
differ only in tag bit 0, lines k and k + SF_WAYS/2 only in the highest tag bit, so a snoop
filter that ignores either bit takes one line for the other.

Line classes: MESI-class lines are read and written by the MESI-class ports; a set may hold
RC lines instead, each used only by the RC port it belongs to (GetV, PutV). RC lines are not
tracked by the directory (rows GV1 and PV1) but are counted within the SF_WAYS of their set.

Phase A (run_sets): one task per set, its operations one after another (the next starts when
the previous one has completed at its client), the sets at the same time. First every line
of the set is taken in order of k (so line 2j+1 is looked up while line 2j is held), then
random loads, stores (GetM, or the silent E-to-M upgrade) and replacements from random ports,
then every holder gives every line up. Since the set's requests are serialized, the test
knows its directory exactly and places the lines in ways by the rule of
doc/units/snoop_filter.rst (a miss allocates the lowest empty way; DIR_I empties a way).
Counted from the REQ messages seen in each operation's window: hits per way (a Get or Put
of a line in the set's ways), misses that allocate into a set already holding other lines,
full sets, RC lookups of a set holding lines, and for each pair of lines that differ in one
tag bit, lookups of one while the other was held. Checked independently of the design at
every miss: no snoop for the line and DATA with grant E (GetS, row GS1), M (GetM, GM1) or V
(GetV, GV1), or COMP (PutV, PV1).

Phase B (EhnTraffic.run): the same lines split among the ports (MESI lines over the MESI
ports, line k of the i-th set to port (k + i) mod n, RC lines to the RC port), several
threads per port: lookups of one set from several ports at once. Every load in both phases
is checked against the data shadow of EhnTraffic, memory after the final flush.
"""

import random
from dataclasses import dataclass

from cocotb.triggers import gather

from dv.env.ehn_defs import D
from dv.tests.top.ehn_traffic import LINE, EhnTraffic

REGION = 0x5_0000_0000          # byte address of tag T0, set 0
LINE_MASK = ~(LINE - 1)
MESI_GETS = (D.REQ_GETS, D.REQ_GETM)
MESI_PUTS = (D.REQ_PUTS, D.REQ_PUTE, D.REQ_PUTM, D.REQ_PUTO)
MISS_GRANT = {D.REQ_GETS: D.GRANT_E, D.REQ_GETM: D.GRANT_M, D.REQ_GETV: D.GRANT_V}
OPC_NAME = {v: k[4:] for k, v in D.names("REQ_").items()}


def clog2(n):
    return (n - 1).bit_length()


@dataclass
class SetLine:
    addr: int            # byte address of the line
    set_idx: int
    k: int               # position in the set's tag list
    tag: int
    rc: bool             # used only by the RC port ``owner``
    owner: int = 0       # phase B port (phase A: the RC port of an RC line)


class SetModel:
    """One set's ways as the specification places lines, and the counts of phase A."""

    def __init__(self, set_idx, lines, n_ways):
        self.set_idx = set_idx
        self.lines = lines
        self.ways = [None] * n_ways       # byte address of the line in each way, or None
        self.hits = [0] * n_ways          # Get or Put lookups that hit each way
        self.get_hits = 0
        self.put_hits = 0
        self.misses = 0
        self.alloc_nonempty = 0           # misses allocating while other lines are held
        self.full = False
        self.full_reached = 0             # times every way became valid
        self.rc_lookups = 0
        self.rc_lookups_held = 0          # RC lookups while the set held MESI lines
        self.n_mesi = sum(1 for ln in lines if not ln.rc)

    def way_of(self, addr):
        return self.ways.index(addr) if addr in self.ways else None

    def held(self):
        return [a for a in self.ways if a is not None]


class EhnSetTraffic(EhnTraffic):
    """sets: list of set indices; rc_k: {set index: set of k that are RC lines}."""

    def __init__(self, test, seed, sets, rc_k=None, threads=4):
        super().__init__(test, seed, lines_per_port=1, threads=threads)
        cfg = self.cfg
        rc_k = rc_k or {}
        n_ways = cfg.sf_ways
        set_w = clog2(cfg.sf_sets)
        tag_w = cfg.params["PA_W"] - 6 - set_w
        if n_ways < 2 or n_ways % 2:
            raise ValueError(f"SF_WAYS {n_ways}: the tag pairs need an even number of ways")
        self.set_w = set_w
        self.top = 1 << (tag_w - 1)
        t0 = REGION >> (6 + set_w)
        if t0 % n_ways or t0 & self.top:
            raise ValueError(f"region {REGION:#x} gives tag {t0:#x}: not aligned to "
                             f"SF_WAYS or has the top tag bit set")
        half = n_ways // 2
        tags = [t0 + k for k in range(half)] + [(t0 ^ self.top) + k for k in range(half)]
        self.mesi_ports = [p for p in range(cfg.n_ccp) if not cfg.port_rc(p)]
        self.rc_ports = [p for p in range(cfg.n_ccp) if cfg.port_rc(p)]
        if not self.mesi_ports:
            raise ValueError("no MESI-class port")
        self.lines = {p: [] for p in range(cfg.n_ccp)}     # phase B: lines per port
        self.models = []
        for i, s in enumerate(sets):
            if not 0 <= s < cfg.sf_sets:
                raise ValueError(f"set {s} outside SF_SETS {cfg.sf_sets}")
            lines = []
            for k, tag in enumerate(tags):
                rc = k in rc_k.get(s, ())
                if rc and not self.rc_ports:
                    raise ValueError(f"set {s} line {k} is RC but no port is RC")
                pool = self.rc_ports if rc else self.mesi_ports
                ln = SetLine(((tag << set_w) | s) * LINE, s, k, tag, rc,
                             pool[(k + i) % len(pool)])
                lines.append(ln)
                self.lines[ln.owner].append(ln.addr)
            if len(lines) > n_ways:
                raise ValueError(f"set {s}: {len(lines)} lines exceed SF_WAYS {n_ways}")
            self.models.append(SetModel(s, lines, n_ways))
        self.by_addr = {ln.addr: ln for m in self.models for ln in m.lines}
        # pairs of lines of one set that differ in one tag bit: {(a, b): lookups}
        self.pair_bit0 = {}
        self.pair_top = {}
        for m in self.models:
            for a in m.lines:
                for b in m.lines:
                    if a.k < b.k and not (a.rc and b.rc):
                        if a.tag ^ b.tag == 1:
                            self.pair_bit0[(a.addr, b.addr)] = 0
                        elif a.tag ^ b.tag == self.top:
                            self.pair_top[(a.addr, b.addr)] = 0
        self.phase_a_ops = 0

    # -- phase A ----------------------------------------------------------------------------
    def holders(self, ln):
        return [p for p in self.mesi_ports
                if self.env.ccp[p].cache.line_state(ln.addr) != "I"]

    async def run_sets(self, ops_per_set):
        await gather(*[self._set_task(m, ops_per_set, random.Random(self.rng.getrandbits(32)))
                       for m in self.models])

    async def _set_task(self, m, n_ops, rng):
        for ln in m.lines:                                  # fill, in order of k
            if ln.rc:
                await self._op(m, ln, ln.owner, "load", rng)
            else:
                await self._op(m, ln, rng.choice(self.mesi_ports),
                               rng.choice(("load", "store")), rng)
        for _ in range(n_ops):
            ln = rng.choice(m.lines)
            r = rng.random()
            if ln.rc:
                kind = ("load" if r < 0.35 else "store" if r < 0.7 else
                        "evict" if r < 0.85 else "acquire")
                await self._op(m, ln, ln.owner, kind, rng)
            elif r < 0.4:
                await self._op(m, ln, rng.choice(self.mesi_ports), "load", rng)
            elif r < 0.75:
                await self._op(m, ln, rng.choice(self.mesi_ports), "store", rng)
            else:
                held = self.holders(ln)
                port = rng.choice(held) if held else rng.choice(self.mesi_ports)
                await self._op(m, ln, port, "evict", rng)
        order = list(m.lines)
        rng.shuffle(order)
        for ln in order:                                    # every holder gives it up
            ports = [ln.owner] if ln.rc else self.holders(ln)
            for p in ports:
                await self._op(m, ln, p, "evict", rng)
        left = m.held()
        self.test.check(not left, f"set {m.set_idx}: lines {[hex(a) for a in left]} still "
                                  f"in the test's ways after every holder gave them up")

    async def _op(self, m, ln, port, kind, rng):
        log = self.env.msg_log
        start = len(log.msgs)
        if kind == "load":
            await self.load(port, ln.addr)
        elif kind == "store":
            off = rng.randrange(0, LINE, 8)
            size = min(rng.choice((8, 16, 32)) if off % 32 == 0 else 8, LINE - off)
            await self.store(port, ln.addr, off, bytes(rng.getrandbits(8)
                                                       for _ in range(size)))
        elif kind == "evict":
            await self.evict(port, ln.addr)
        else:
            await self.env.ccp[port].cache.acquire()
        self.ops += 1
        self.phase_a_ops += 1
        window = log.msgs[start:]
        for req in window:
            if req.link == "req" and req.port == port and (req.addr & LINE_MASK) == ln.addr:
                self._account(m, ln, req, window)
        w = m.way_of(ln.addr)
        if w is not None and not self.holders(ln):
            m.ways[w] = None                                # the last holder gave it up
        full = all(a is not None for a in m.ways)
        if full and not m.full:
            m.full_reached += 1
        m.full = full

    def _account(self, m, ln, req, window):
        opc = req.opcode
        name = OPC_NAME.get(opc, opc)
        where = (f"set {m.set_idx} line {ln.addr:#x} (k {ln.k}) {name} from port {req.port} "
                 f"at cycle {req.cycle}")
        if ln.rc:
            if opc not in (D.REQ_GETV, D.REQ_PUTV):
                self.test.check(False, f"{where}: an RC line sent a MESI-class request")
                return
            m.rc_lookups += 1
            held = m.held()
            if held:
                m.rc_lookups_held += 1
            self._pairs(ln, held)
            self._check_miss_answer(where, ln, req, window)
            return
        w = m.way_of(ln.addr)
        if opc in MESI_GETS:
            if w is not None:
                m.hits[w] += 1
                m.get_hits += 1
                return
            held = m.held()
            if held:
                m.alloc_nonempty += 1
            self._pairs(ln, held)
            free = [i for i, a in enumerate(m.ways) if a is None]
            if not free:
                self.test.check(False, f"{where}: the test placed more than SF_WAYS lines "
                                       f"in the set")
                return
            m.ways[free[0]] = ln.addr                       # lowest empty way
            m.misses += 1
            self._check_miss_answer(where, ln, req, window)
        elif opc in MESI_PUTS:
            if w is None:
                self.test.check(False, f"{where}: Put of a line the set's holders do not "
                                       f"hold")
                return
            m.hits[w] += 1
            m.put_hits += 1
        else:
            self.test.check(False, f"{where}: unexpected request opcode on a MESI line")

    def _pairs(self, ln, held):
        for other in held:
            key = (min(ln.addr, other), max(ln.addr, other))
            if key in self.pair_bit0:
                self.pair_bit0[key] += 1
            elif key in self.pair_top:
                self.pair_top[key] += 1

    def _check_miss_answer(self, where, ln, req, window):
        """A lookup of a line no client holds (rows GS1, GM1, GV1, PV1): no snoop of the
        line; DATA with grant E, M or V, or COMP for a PutV."""
        after = window[window.index(req):]
        snoops = [x for x in after if x.link == "snp" and (x.addr & LINE_MASK) == ln.addr]
        self.test.check(not snoops, f"{where}: line held by no client, yet snoop opcode "
                                    f"{snoops[0].opcode if snoops else 0} to port "
                                    f"{snoops[0].port if snoops else 0}: the snoop filter "
                                    f"found it held")
        if req.opcode == D.REQ_PUTV:
            ans = [x for x in after if x.port == req.port and x.link == "hrsp"
                   and x.txnid == req.txnid]
            self.test.check(bool(ans) and ans[0].opcode == D.RSPH_COMP,
                            f"{where}: answer {ans[0].opcode if ans else None}, expected "
                            f"COMP (row PV1)")
            return
        ans = [x for x in after if x.port == req.port and x.link in ("hdat", "hrsp")
               and x.txnid == req.txnid]
        exp = MISS_GRANT[req.opcode]
        ok = bool(ans) and ans[0].link == "hdat" and ans[0].grant == exp
        got = (f"{ans[0].link} opcode {ans[0].opcode} grant {ans[0].grant}" if ans
               else "none")
        self.test.check(ok, f"{where}: line held by no client, answer {got}, expected DATA "
                            f"with grant {exp}")

    # -- phase B cover ----------------------------------------------------------------------
    def same_set_close(self, since, within=2):
        """REQ handshakes of a chosen set within ``within`` cycles of the previous REQ of the
        same set (any port), from cycle ``since``: a cover point, logged."""
        last = {}
        close = 0
        for x in self.env.msg_log.msgs:
            if x.link != "req" or x.cycle < since:
                continue
            ln = self.by_addr.get(x.addr & LINE_MASK)
            if ln is None:
                continue
            prev = last.get(ln.set_idx)
            if prev is not None and x.cycle - prev <= within:
                close += 1
            last[ln.set_idx] = x.cycle
        return close

    # -- reached checks ---------------------------------------------------------------------
    def check_reached(self):
        """Phase A must have reached what it is for; fails the test otherwise."""
        chk = self.test.check
        for m in self.models:
            s = m.set_idx
            for w in range(1, m.n_mesi):
                chk(m.hits[w] > 0, f"set {s}: no hit on way {w}")
            chk(m.alloc_nonempty >= m.n_mesi - 1,
                f"set {s}: {m.alloc_nonempty} misses allocated into a set holding other "
                f"lines, expected at least {m.n_mesi - 1}")
            if m.n_mesi == len(m.ways):
                chk(m.full_reached > 0, f"set {s}: never held SF_WAYS lines at once")
            if m.n_mesi < len(m.lines):
                chk(m.rc_lookups_held > 0, f"set {s}: no RC lookup while it held lines")
        for name, pairs in (("tag bit 0", self.pair_bit0), ("top tag bit", self.pair_top)):
            for (a, b), n in pairs.items():
                chk(n > 0, f"lines {a:#x} and {b:#x} (differ in {name} only): neither was "
                           f"looked up while the other was held")

    def report(self):
        lines = []
        for m in self.models:
            lines.append(f"set {m.set_idx}: {m.n_mesi} MESI + {len(m.lines) - m.n_mesi} RC "
                         f"lines; hits per way {m.hits} (Get {m.get_hits}, Put {m.put_hits});"
                         f" misses {m.misses}, into a non-empty set {m.alloc_nonempty}; full "
                         f"{m.full_reached} times; RC lookups {m.rc_lookups}, with lines "
                         f"held {m.rc_lookups_held}")
        lines.append(f"tag-bit-0 pairs looked up against each other: "
                     f"{sum(1 for n in self.pair_bit0.values() if n)}/{len(self.pair_bit0)} "
                     f"({sum(self.pair_bit0.values())} lookups); top-tag-bit pairs: "
                     f"{sum(1 for n in self.pair_top.values() if n)}/{len(self.pair_top)} "
                     f"({sum(self.pair_top.values())} lookups)")
        return lines
