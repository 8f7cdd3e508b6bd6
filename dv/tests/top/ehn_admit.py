"""Admission of every requester class: what the admission tests read and expect.

Written from doc/units/ingress.rst ("Admission, retry and credit": per-port reserved
entries RSV_PORT, the shared pool SHR and its Put reserve RSV_PUT), doc/units/tracker.rst
(request entries: TRK_DEPTH minus max(2, TRK_DEPTH / 32) victim entries) and the admission
registers agreed for this revision of the register map: HN_IOCFG (the I/O class's
arbitration weight and its limit on the shared pool) and HN_POOLCAP (the per-port cap on
the shared pool). Field names are taken from the register description (the compiled
SystemRDL of the register model); a register or field that the description lacks is
reported as a failure by the test that needs it (a check that cannot run fails).

- AdmitRegs: reads and writes of HN_IOCFG.WEIGHT / LIMIT and HN_POOLCAP's cap field, and
  HN_PORTCFGn.WEIGHT, through the APB agent;
- effective_cap() / effective_io_limit(): the value a register field acts as (0 selects the
  default, CAP_DEF = max(1, SHR / N_CCP) or IO_LIM_DEF = SHR - RSV_PUT; a value above SHR
  acts as SHR: doc/units/ingress.rst, Configuration);
- pool_shares(): the expected entries per requester (coherent ports and the I/O class) when
  every requester always has Get-class requests waiting: a coherent port its RSV_PORT
  reserved entries plus its weighted part of the pool Gets may use (SHR - RSV_PUT), each
  requester's pool part at most its cap (HN_POOLCAP for a coherent port, HN_IOCFG.LIMIT for
  the I/O class, which has no reserve), what a capped requester cannot take shared by the
  others in proportion to their weights (water filling).
"""

from dv.env.ehn_defs import D
from dv.env.ehn_regmodel import MAP, reg_has
from dv.tests.top.test_deep_outstanding import admission_sizes

IOCFG = "HN_IOCFG"
POOLCAP = "HN_POOLCAP"
# candidate field names, in order, for what the register map agreed (the first the
# description has is used)
IOCFG_WEIGHT = ("WEIGHT", "IO_WEIGHT")
IOCFG_LIMIT = ("LIMIT", "POOL_LIMIT", "IO_LIMIT")
POOLCAP_CAP = ("CAP", "POOL_CAP", "PORT_CAP")


def find_field(reg, names):
    """The register's field of the first name it has, else its only field, else None."""
    if not reg_has(reg):
        return None
    fields = MAP.reg(reg).fields
    for n in names:
        for f in fields:
            if f.name == n:
                return f
    if len(fields) == 1:
        return fields[0]
    return None


def missing(reg, names):
    """Text of what the description lacks for (reg, names), or "" when it has it."""
    if not reg_has(reg):
        return f"{reg} is not in the register description"
    if find_field(reg, names) is None:
        return f"{reg} has no field {' or '.join(names)} in the register description"
    return ""


class AdmitRegs:
    def __init__(self, test):
        self.t = test
        self.apb = test.env.apb

    async def read(self, reg):
        val = await self.apb.read(MAP.addr(reg))
        return None if val is None else val

    async def field(self, reg, names):
        f = find_field(reg, names)
        val = await self.read(reg)
        if f is None or val is None:
            return None
        return f.get(val)

    async def write_field(self, reg, names, value):
        """Read-modify-write of one field; checks the read-back."""
        f = find_field(reg, names)
        old = await self.read(reg) or 0
        new = f.put(old, value)
        await self.apb.write(MAP.addr(reg), new)
        got = await self.read(reg)
        self.t.check(got is not None and f.get(got) == value,
                     f"{reg}.{f.name} written {value}, reads "
                     f"{None if got is None else f.get(got)}")

    async def set_port_weight(self, port, weight):
        cfg = self.t.cfg
        cls = D.CLASS_RC if cfg.port_rc(port) else D.CLASS_MESI
        val = cls | (weight << D.HN_PORTCFG_WEIGHT_LSB)
        await self.apb.write(D.HN_PORTCFG0 + 4 * port, val)
        await self.apb.expect(D.HN_PORTCFG0 + 4 * port, val, f"HN_PORTCFG{port}")


def request_entries(trk_depth):
    return trk_depth - max(2, trk_depth // 32)


def effective_cap(cfg, raw):
    """HN_POOLCAP.CAP as the ingress uses it: pool entries one coherent port may hold."""
    _, shr, _ = admission_sizes(cfg.trk_depth, cfg.n_ccp)
    if raw == 0:
        return max(1, shr // cfg.n_ccp)
    return min(raw, shr)


def effective_io_limit(cfg, raw):
    """HN_IOCFG.LIMIT as the ingress uses it: entries the I/O class may hold."""
    _, shr, rsv_put = admission_sizes(cfg.trk_depth, cfg.n_ccp)
    if raw == 0:
        return shr - rsv_put
    return min(raw, shr)


def water_fill(pool, weights, caps):
    """Pool entries per requester: shares in proportion to the weights, none above its cap
    (None: no cap), what a capped requester leaves shared by the others the same way."""
    n = len(weights)
    share = [0.0] * n
    free = list(range(n))
    left = float(pool)
    while free and left > 1e-9:
        wsum = sum(weights[i] for i in free)
        if wsum <= 0:
            break
        give = {i: left * weights[i] / wsum for i in free}
        capped = [i for i in free if caps[i] is not None and share[i] + give[i] >= caps[i]]
        if not capped:
            for i in free:
                share[i] += give[i]
            left = 0.0
            break
        for i in capped:
            left -= caps[i] - share[i]
            share[i] = float(caps[i])
            free.remove(i)
    return share


def pool_shares(cfg, port_weights, io_weight=None, io_limit=None, cap=None):
    """Expected entries per requester with every requester's Gets always waiting: a list
    for the coherent ports, and the I/O class's entries (None when io_weight is None)."""
    rsv_port, shr, rsv_put = admission_sizes(cfg.trk_depth, cfg.n_ccp)
    pool = shr - rsv_put
    weights = [max(1, w) for w in port_weights]
    caps = [cap] * len(weights)
    if io_weight is not None:
        weights.append(max(1, io_weight))
        caps.append(io_limit)
    share = water_fill(pool, weights, caps)
    ports = [rsv_port + s for s in share[:cfg.n_ccp]]
    io = share[cfg.n_ccp] if io_weight is not None else None
    return ports, io
