"""The safety manager's timeout report as the race tests watch it: ``sm_tmo_err_valid``,
``sm_tmo_err_kind`` and ``sm_tmo_err_trk`` of ehn_top (the wires of ``tmo_err_*``, named by
doc/units/safety.rst, Ports), sampled every cycle in the link engine's sampling step (the
values the design sampled at that edge, numbered as the monitors number their messages).

``TmoReportWatch(test, kind, on_report=None)``; ``start()`` returns False (after a test
error) when a wire is missing, so the report cycle cannot be observed; ``reports`` lists
(cycle, entry) of every report of that kind; ``on_report(cycle, entry)`` is called for each.
"""

NAMES = ("sm_tmo_err_valid", "sm_tmo_err_kind", "sm_tmo_err_trk")


class TmoReportWatch:
    def __init__(self, test, kind, on_report=None):
        self.test = test
        self.kind = kind
        self.on_report = on_report
        self.reports = []

    def start(self):
        top = self.test.env.dut.u_dut
        self.sig = {n: getattr(top, n, None) for n in NAMES}
        missing = [n for n, h in self.sig.items() if h is None]
        if not self.test.check(not missing, f"ehn_top wires {missing} not found: the report "
                                            f"cycle cannot be observed"):
            return False
        eng = self.test.env.engine
        eng.at(eng.cycle + 1, self._watch)
        return True

    def _watch(self):
        eng = self.test.env.engine
        sig = self.sig
        if int(sig["sm_tmo_err_valid"].value) and int(sig["sm_tmo_err_kind"].value) == self.kind:
            trk = int(sig["sm_tmo_err_trk"].value)
            self.reports.append((eng.cycle, trk))
            if self.on_report is not None:
                self.on_report(eng.cycle, trk)
        eng.at(eng.cycle + 1, self._watch)
