"""Model of the background scrubber and of errors planted in stored rows, for the ECC tests.
Written from doc/units/snoop_filter.rst (ECC handling, Background scrubber); nothing here is
taken from the RTL. Cycle numbers are the bench's (sf_bench.py).

Scrub reads: in a cycle with lk_ready_o high and lk_valid_i low, L0 reads the set of the scrub
counter (0 after reset, plus one per scrub read, wrapping at SF_SETS). The bench calls read()
in every such cycle, from the values it drove and sampled.

Abandonment of a scrub read in cycle r of set s (writes and reports nothing):
  (a) a live lookup of s accepted in r-3 .. r-1 (in L2, L3 or U at the scrub's L1), or an
      update of s written by W in r+1 (its lookup accepted in r-4);
  (b) a lookup of s accepted in r+1 .. r+4 (killed ones too).
A completed scrub whose read found a correctable error writes the row back in W (r+5); one
that found a correctable / an uncorrectable error queues a flt_corr_o / flt_uncorr_o report
that goes out in the first cycle without a result from r+5 on; reports of one kind waiting
together give one pulse.

Errors: a correctable error of set s is in every read from its planting cycle until a row
write of s (an update's W, or a completed scrub's W) clears it; a read in the cycle of that
write sees the written row (bank or write buffer). An uncorrectable way stays (no legal
update writes it, the scrubber does not rewrite it as good data). An uncorrectable PLRU field
is cleared by an update's write (the update touches the tree and re-encodes it); a scrub
does not write a row whose errors are all uncorrectable."""

from collections import deque


class ScrubModel:
    def __init__(self, sf_sets):
        self.sf_sets = sf_sets
        self.reset()

    def reset(self):
        self.ctr = 0
        self.reads = deque()  # (cycle, set) scrub reads not yet resolved
        self.acc = deque(maxlen=32)  # (cycle, set, Lookup) accepted lookups
        self.writes = deque(maxlen=32)  # (W cycle, set) update writes
        self.pend_corr = []  # earliest pulse cycle of each waiting report
        self.pend_uncorr = []
        self.corr = {}  # set -> [planted cycle, cleared cycle or None]
        self.plru_uncorr = {}  # set -> [planted cycle, cleared cycle or None]
        self.way_uncorr = {}  # set -> number of uncorrectable ways
        # statistics
        self.n_reads = 0
        self.n_abandoned = 0
        self.n_scrub_fixes = 0
        self.n_corr_reports = 0
        self.n_uncorr_reports = 0

    # --- planted errors -----------------------------------------------------
    def plant_corr(self, s, cycle):
        self.corr[s] = [cycle, None]

    def plant_plru_uncorr(self, s, cycle):
        self.plru_uncorr[s] = [cycle, None]

    def plant_way_uncorr(self, s):
        self.way_uncorr[s] = self.way_uncorr.get(s, 0) + 1

    @staticmethod
    def _present(rec, t):
        return rec is not None and rec[0] <= t and (rec[1] is None or rec[1] > t)

    @staticmethod
    def _clear(rec, w):
        if rec is not None and rec[0] <= w and (rec[1] is None or rec[1] > w):
            rec[1] = w

    def corr_at(self, s, t):
        return self._present(self.corr.get(s), t)

    def uncorr_at(self, s, t):
        return self.way_uncorr.get(s, 0) > 0 or self._present(self.plru_uncorr.get(s), t)

    def expect(self, s, t, poisoned):
        """(flt_corr_o, flt_uncorr_o, rs_rec_o) of a lookup of set s read in cycle t."""
        return (int(self.corr_at(s, t)), int(self.uncorr_at(s, t)), int(poisoned))

    # --- events from the bench -----------------------------------------------
    def read(self, cycle):
        self.reads.append((cycle, self.ctr))
        self.ctr = (self.ctr + 1) % self.sf_sets
        self.n_reads += 1

    def accept(self, cycle, s, lk):
        self.acc.append((cycle, s, lk))

    def update_written(self, s, w):
        self.writes.append((w, s))
        self._clear(self.corr.get(s), w)
        self._clear(self.plru_uncorr.get(s), w)

    def tick(self, cycle):
        """Resolve the scrub reads of cycle - 4 and earlier (all lookups that can abandon
        them are accepted by then)."""
        while self.reads and self.reads[0][0] <= cycle - 4:
            r, s = self.reads.popleft()
            abandon = False
            for (c, q, lk) in self.acc:
                if q != s:
                    continue
                if r - 3 <= c <= r - 1 and not lk.killed:
                    abandon = True
                if r + 1 <= c <= r + 4:
                    abandon = True
            if any(q == s and w == r + 1 for (w, q) in self.writes):
                abandon = True
            if abandon:
                self.n_abandoned += 1
                continue
            if self.corr_at(s, r):
                self._clear(self.corr.get(s), r + 5)
                self.pend_corr.append(r + 5)
                self.n_scrub_fixes += 1
            if self.uncorr_at(s, r):
                self.pend_uncorr.append(r + 5)

    def pulse(self, cycle):
        """Expected (flt_corr_o, flt_uncorr_o) in a cycle without a result; consumes the
        reports that go out."""
        out = []
        for name in ("pend_corr", "pend_uncorr"):
            lst = getattr(self, name)
            due = [x for x in lst if x <= cycle]
            setattr(self, name, [x for x in lst if x > cycle])
            out.append(int(bool(due)))
        self.n_corr_reports += out[0]
        self.n_uncorr_reports += out[1]
        return out[0], out[1]

    def stats(self):
        return (f"scrub reads {self.n_reads} abandoned {self.n_abandoned} row fixes "
                f"{self.n_scrub_fixes} flt_corr_o reports {self.n_corr_reports} flt_uncorr_o "
                f"reports {self.n_uncorr_reports}")
