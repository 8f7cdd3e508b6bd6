"""Totals of the fault campaign (dv/tests/top/ehn_fault_campaign.py) over a run's tests:
the figures the campaign is measured by, one METRIC line each (fault_injections,
fault_detected_frac, fault_contained_frac, fault_hangs), summed from the per-kind lines of
the kinds' tests. Printed by dv/run.py after every test's METRIC lines. Plain Python (no
simulator import), so that the runner can load it.
"""

# The campaign's tests (one per kind, dv/tests/top/test_fault_<kind>.py) and its total
# target: at least 500 injections over the configurations run, on fixed seeds.
CAMPAIGN_KINDS = ("ccp_parity", "ccp_illegal", "mem_resp", "mem_tmo", "snp_tmo", "req_tmo",
                  "sf_corr", "sf_uncorr", "inj_ccp_par", "iop_proto", "mem_bresp",
                  "iso_auto", "dir_state")
TOTAL_INJECTIONS = 500


def campaign_totals(case_metrics, config):
    """The campaign's totals, as METRIC lines, from the per-kind lines of a run.

    case_metrics: {"<config>::<test>": [METRIC lines]} of every test the run selected;
    config: the name the lines end with (the run's configurations joined by "+").
    The sums go over every campaign test selected (every configuration); a selected
    campaign test that printed no fault_injections_<kind> line (a crash, a build error)
    counts as none made, and the totals are then MISSED whatever the others show. Returns
    no lines when the run selected no campaign test."""
    n = det = cont = hangs = 0
    missing = []
    selected = 0
    for case, lines in case_metrics.items():
        kind = case.split("::")[1][len("fault_"):]
        if not case.split("::")[1].startswith("fault_") or kind not in CAMPAIGN_KINDS:
            continue
        selected += 1
        vals = {}
        for ln in lines:
            f = ln.split()
            if len(f) >= 3 and f[0] == "METRIC":
                vals[f[1]] = float(f[2])
        k_n = vals.get(f"fault_injections_{kind}")
        if k_n is None:
            missing.append(case)
            continue
        k_n = int(k_n)
        n += k_n
        det += round(vals.get(f"fault_detected_frac_{kind}", 0.0) * k_n)
        cont += round(vals.get(f"fault_contained_frac_{kind}", 0.0) * k_n)
        hangs += int(vals.get(f"fault_hangs_{kind}", k_n))
    if not selected:
        return []
    ok = not missing

    def line(name, value, unit, op, target, met):
        return (f"METRIC {name} {value} {unit} target {op}{target} "
                f"{'met' if met and ok else 'MISSED'} config {config}")

    frac = (lambda x: round(x / n, 3) if n else 0.0)  # noqa: E731
    out = [line("fault_injections", n, "injections", ">=", TOTAL_INJECTIONS,
                n >= TOTAL_INJECTIONS),
           line("fault_detected_frac", frac(det), "fraction", "==", 1.0, n and det == n),
           line("fault_contained_frac", frac(cont), "fraction", "==", 1.0, n and cont == n),
           line("fault_hangs", hangs, "injections", "==", 0, hangs == 0)]
    if missing:
        out.append(f"NOTICE fault campaign totals: no figures from {', '.join(missing)} "
                   f"(counted as none made)")
    return out
