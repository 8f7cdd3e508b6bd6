"""Directory errors in the way of a line other than the one requested, with a dirty owner at
another client, and a request that hits a good way of that set (doc/protocol.rst, Directory
errors: a lookup that hits a good way of a set with a recoverable way is served once the
recovery has taken the update; the recovery acts on the damaged way's own line, never on the
requester's). Run per mode by the test files that subclass it.

Per case, in a fresh snoop-filter set (set index: the low log2(SF_SETS) bits of the line
address), with the cases and the damage of ehn_dir_error.py (OTHER_LINE: EM with dirty data,
E clean, S (MESI, MESIF), O (MOESI), F (MESIF with three MESI-class ports), and EM-code, a
state code the mode lacks written with good ECC):

- the damaged line X is brought into the case's state (EhnDirErrorTest.make_state, which also
  names the requester R, a client that does not hold X);
- a second line Z of the same set is stored by a MESI-class port D other than R (D holds Z in
  M with the test's dirty bytes: memory still has the initial pattern);
- X's way is damaged in the RAM model's storage (ehn_sf_inject.py, unchanged: two bits of its
  state word inverted, or the code the mode lacks);
- R reads Z: a hit on a good way of the set. It must be served with D's dirty line (forwarded
  from D), not poisoned and not answered RSPH_ERR.

Checked besides, as in ehn_dir_error.py: X is recalled from every MESI-class port (one
answered recall each, every MESI-class port in I afterwards), X's dirty data (EM, EM-code, O)
reaches memory, HN_FLT_STATUS and the directory fault event (R's port, the set, X's way), no
client reads X stale after R stores new bytes to it; then Z: every client reads D's bytes
(no stale copy of Z either, memory holds them after every holder gives Z up), and the set
works afterwards. Every grant, snoop and memory write is checked by the scoreboard's model,
which knows X's directory is lost (expect_dir_error) and Z's is not.

The faults caught: a hit in a set with a bad way answered RSPH_ERR or served from memory's
stale copy (Z's owner not snooped), a recovery that acts on the requester's line instead of
X's, a recall that drops X's dirty copy.
"""

from dv.tests.top.ehn_dir_error import EhnDirErrorTest

Z_BYTES = bytes((0x70 + 3 * i) & 0xFF for i in range(64))


class EhnDirErrorHitTest(EhnDirErrorTest):
    OTHER_LINE = True

    def z_owner(self, reader, x_state):
        """A MESI-class port other than the requester; where there are enough, one that
        holds no copy of X."""
        mesi = self.mesi_ports()
        used = {mesi[0]} | ({mesi[1]} if x_state in ("O", "F", "S") and len(mesi) > 1
                            else set())
        free = [p for p in mesi if p != reader and p not in used]
        if free:
            return free[-1]
        return next(p for p in mesi if p != reader)

    async def one(self, s, case, sb):
        cfg = self.cfg
        state = "EM" if case in ("EM-code", "E") else case
        mesi = self.mesi_ports()
        e = mesi[0]
        ec = self.env.ccp[e].cache
        line, line_z, line3, _ = self.lines_of(s, 4)
        dirty = bytes((0xE0 + i) & 0xFF for i in range(64))
        orig = self.env.store.line(line)
        z_orig = self.env.store.line(line_z)
        reader = await self.make_state("E" if case == "E" else state, line, dirty)
        d = self.z_owner(reader, state)
        await self.env.ccp[d].cache.write(line_z, Z_BYTES)
        await self.cycles(100)
        st, owner, sharers = sb.model.lines[line >> 6].dir()
        if not self.check(st == state, f"case {case}: the model holds line {line:#x} in {st} "
                                       f"(test construction)"):
            return
        zst = sb.model.lines[line_z >> 6].dir()
        if not self.check(zst[0] == "EM" and zst[1] == d,
                          f"case {case}: the model holds line {line_z:#x} as {zst}, expected "
                          f"EM owned by port {d} (test construction)"):
            return
        dmg = self.damage_lost(case, line, st, owner, sharers, sb)
        if dmg is None:
            return
        set_idx, way, src, n_flt, n_recalls, since = dmg
        rcache = self.env.ccp[reader].cache
        if rcache.rc:
            await rcache.acquire()
        data, poison = await rcache.read(line_z)
        self.check(data == Z_BYTES and not poison,
                   f"case {case}: port {reader}'s read of {line_z:#x} (a good way of the set, "
                   f"dirty at port {d}) returned {data.hex()} poisoned {poison}, expected "
                   f"port {d}'s line {Z_BYTES.hex()} (memory {z_orig.hex()})")
        errs = [x for x in rcache.err_answers if x[1] in (line, line_z)]
        self.check(not errs, f"case {case}: port {reader} got RSPH_ERR {errs} for a request "
                             f"that hits a good way of the set")
        await self.wait_recalled(case, line, n_recalls)
        base = self.env.store.line(line)
        want = orig if case == "E" else dirty
        if state in ("EM", "O"):
            self.check(base == want, f"case {case}: memory holds {base.hex()} after the "
                                     f"recovery, expected the owner's line {want.hex()}")
        await self.check_faults(case, src, reader, set_idx, way, n_flt)
        self.bad_lines.discard(line)
        sb.clear_dir_error(line)
        for a in self.env.ccp:
            a.cache.lost_lines.discard(line)
        await self.no_stale_copy(case, line, base, rcache)
        # Z: no client reads a stale copy either
        for a in self.env.ccp:
            c = a.cache
            if c.rc and c is not rcache:
                await c.acquire()
            zd, zp = await c.read(line_z)
            self.check(zd == Z_BYTES and not zp,
                       f"case {case}: port {c.port} reads line {line_z:#x} as {zd.hex()} "
                       f"(poisoned {zp}), expected port {d}'s line {Z_BYTES.hex()}")
        for p in range(cfg.n_ccp):
            await self.env.ccp[p].cache.evict(line)
            await self.env.ccp[p].cache.evict(line_z)
        await self.cycles(max(m.max_write_latency() for m in self.env.mem) + 50)
        zm = self.env.store.line(line_z)
        self.check(zm == Z_BYTES, f"case {case}: memory line {line_z:#x} holds {zm.hex()} "
                                  f"after every holder gave it up, expected {Z_BYTES.hex()}")
        # the set works afterwards
        await ec.read(line3)
        await ec.evict(line3)
        self.logger.info(f"case {case}: set {set_idx} way {way}, Z {line_z:#x} dirty at port "
                         f"{d} read by port {reader}, fault events "
                         f"{self.probe.events[n_flt:]}, since cycle {since}")
