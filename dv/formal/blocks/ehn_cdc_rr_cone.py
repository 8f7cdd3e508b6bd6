#!/usr/bin/env python3
"""Structural clock-domain check of ehn_cdc_rr: each side's flops are decided from its own
domain only (doc/units/common.rst, ehn_cdc_rr; doc/units/register_block.rst, The crossing and
What each reset alone does).

Yosys (read_slang, proc, flatten) gives the cell's bit-level netlist as JSON; every flop is put
in the domain of its clock (src_clk: the requester, the APB side; dst_clk: the responder, the
core side). Synchronizer flops are those of ehn_sync (their source location). Rules:

1. The combinational fan-in of every input of a flop (data, enable, asynchronous load or
   reset) holds no flop or input port of the other domain, except that a flop may take the
   other side's word register: the requester's request word (the flops whose fan-in reaches
   src_req_data_i) on the responder side, the responder's response word (fan-in reaching
   dst_rsp_data_i) on the requester side. The word registers are the only signals the page
   lets cross without a synchronizer (they do not change while the other side reads them).
   A synchronizer's first stage is the one flop that takes another domain's level, and only
   on its data input.
2. A synchronizer's data input is a flop output, with no logic between.
3. An output port of one domain has no flop or input of the other domain in its fan-in, except
   the other side's word in a data output (src_rsp_data_o, dst_req_data_o).

A violation of rule 1 on the requester side is an answer decided from a responder flop that
may change at any time relative to src_clk (for example a flag set by the responder's
asynchronous reset): each flop that samples it may take another value, or go metastable.
Simulation and a proof of the cell's behaviour in a zero-delay model both see every flop take
the same value, so neither can show that hazard; this check shows whether it can exist. The
combinational fan-in is taken per cell (any output bit of a cell depends on all its input
bits), which may report a path that a bit-level view would not have.

  python3 dv/formal/blocks/ehn_cdc_rr_cone.py [--req-w N] [--rsp-w N]

Prints one result line, judged as make formal judges its jobs (dv/known_issues.py: a failure
passes only where README.md's Known issues section lists "formal-blocks::cdc_rr_cone"), with
every violation after it; exit status 1 on a failure that is not listed, which includes Yosys
not running and a netlist that cannot be read. Python 3 standard library only.
"""

import argparse
import json
import os
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(
    os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import known_issues  # noqa: E402  (the shared gate, dv/known_issues.py)
TASK = "formal-blocks::cdc_rr_cone"
SYNC_SRC = "ehn_sync.v"
FLOPS = ("$dff", "$adff", "$aldff", "$dffe", "$adffe", "$aldffe", "$sdff", "$sdffe",
         "$sdffce", "$dffsr", "$dffsre")
WORD_IN = {"dst": "dst_rsp_data_i", "src": "src_req_data_i"}   # each side's word input
DATA_OUT = ("src_rsp_data_o", "dst_req_data_o")


class CheckFailed(Exception):
    def __init__(self, text, details=()):
        super().__init__(text)
        self.text = text
        self.details = list(details)


def fail(text, details=()):
    raise CheckFailed(text, details)


def netlist(req_w, rsp_w):
    with tempfile.TemporaryDirectory() as tmp:
        out = os.path.join(tmp, "cdc_rr.json")
        script = (f"read_slang -I rtl/include --top ehn_cdc_rr -G REQ_W={req_w} "
                  f"-G RSP_W={rsp_w} -f rtl/common/common.f; hierarchy -top ehn_cdc_rr; "
                  f"proc; flatten; opt_clean; write_json {out}")
        try:
            res = subprocess.run(["yosys", "-q", "-p", script], cwd=ROOT,
                                 capture_output=True, text=True, timeout=600)
        except (OSError, subprocess.TimeoutExpired) as exc:
            fail(f"cannot run yosys: {exc}")
        if res.returncode != 0 or not os.path.exists(out):
            fail(f"yosys ended with status {res.returncode}",
                 (res.stdout + res.stderr).strip().splitlines()[-10:])
        with open(out) as fh:
            return json.load(fh)["modules"]["ehn_cdc_rr"]


def domain_of_port(name):
    return name.split("_", 1)[0] if name.split("_", 1)[0] in ("src", "dst") else None


def check(mod):
    ports = mod["ports"]
    clk = {}
    for dom in ("src", "dst"):
        bits = ports.get(f"{dom}_clk", {}).get("bits", [])
        if len(bits) != 1:
            fail(f"no one-bit port {dom}_clk in the netlist")
        clk[bits[0]] = dom
    driver = {}         # net bit -> ("port", name, i) | ("flop", cell, i) | ("comb", cell)
    for name, p in ports.items():
        if p["direction"] == "input":
            for i, b in enumerate(p["bits"]):
                driver[b] = ("port", name, i)
    flops = {}
    for cname, c in mod["cells"].items():
        conn, dirs = c["connections"], c.get("port_directions", {})
        if c["type"] in FLOPS:
            dom = clk.get(conn["CLK"][0])
            if dom is None:
                fail(f"flop {cname} is clocked by neither src_clk nor dst_clk")
            sync = SYNC_SRC in c.get("attributes", {}).get("src", "")
            flops[cname] = (dom, sync, c)
            for i, b in enumerate(conn["Q"]):
                driver[b] = ("flop", cname, i)
        else:
            for pn, bits in conn.items():
                if dirs.get(pn) == "output":
                    for b in bits:
                        driver[b] = ("comb", cname)

    def cone(bits):
        """Flop bits and input port bits in the combinational fan-in of the net bits."""
        seen, found, todo = set(), set(), [b for b in bits if isinstance(b, int)]
        while todo:
            b = todo.pop()
            if b in seen:
                continue
            seen.add(b)
            d = driver.get(b)
            if d is None:
                continue
            if d[0] in ("port", "flop"):
                found.add(d)
                continue
            c = mod["cells"][d[1]]
            for pn, pb in c["connections"].items():
                if c.get("port_directions", {}).get(pn) == "input":
                    todo.extend(x for x in pb if isinstance(x, int))
        return found

    def dom_of(src):
        return domain_of_port(src[1]) if src[0] == "port" else flops[src[1]][0]

    word = {"src": set(), "dst": set()}     # the other side's word bits each side may take
    for cname, (dom, sync, c) in flops.items():
        for i, b in enumerate(c["connections"]["D"]):
            if any(s[0] == "port" and s[1] == WORD_IN[dom] for s in cone([b])):
                word["dst" if dom == "src" else "src"].add((cname, i))
    if not word["src"] or not word["dst"]:
        fail("no request or response word register found (no flop fed by src_req_data_i "
             "or dst_rsp_data_i)")

    def name(src):
        if src[0] == "port":
            return f"port {src[1]}[{src[2]}]"
        attr = flops[src[1]][2].get("attributes", {}).get("src", "")
        return f"{flops[src[1]][0]} flop {src[1].replace('$driver$', '')}[{src[2]}] ({attr})"

    bad = []
    for cname, (dom, sync, c) in flops.items():
        other = "dst" if dom == "src" else "src"
        for pn, bits in c["connections"].items():
            if pn in ("Q", "CLK"):
                continue
            if sync and pn == "D":
                for b in bits:
                    d = driver.get(b)
                    if d is None or d[0] != "flop":
                        bad.append(f"rule 2: synchronizer {name(('flop', cname, 0))} input D "
                                   f"is not a flop output")
                continue
            for s in sorted(cone(bits), key=str):
                if s[0] == "port" and domain_of_port(s[1]) is None:
                    continue
                if dom_of(s) != other:
                    continue
                if s[0] == "flop" and pn == "D" and (s[1], s[2]) in word[dom]:
                    continue
                bad.append(f"rule 1: {dom} flop {cname.replace('$driver$', '')} input {pn} "
                           f"takes {name(s)}")
    for pname, p in ports.items():
        dom = domain_of_port(pname)
        if p["direction"] != "output" or dom is None:
            continue
        other = "dst" if dom == "src" else "src"
        for s in sorted(cone(p["bits"]), key=str):
            if (s[0] == "port" and domain_of_port(s[1]) is None) or dom_of(s) != other:
                continue
            if s[0] == "flop" and pname in DATA_OUT and (s[1], s[2]) in word[dom]:
                continue
            bad.append(f"rule 3: {dom} output {pname} takes {name(s)}")
    return sorted(set(bad))


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--req-w", type=int, default=49)     # the register block's crossing
    ap.add_argument("--rsp-w", type=int, default=33)
    args = ap.parse_args()
    try:
        bad = check(netlist(args.req_w, args.rsp_w))
        if bad:
            fail(f"{len(bad)} path(s) from the other clock domain outside the synchronizers "
                 f"and the word registers", bad)
        ok, items, details = True, [], []
    except CheckFailed as exc:
        # the first line names the count of paths, so a known-issue line that quotes it
        # excuses that many and no other
        ok, items, details = False, [exc.text], exc.details
    failed, line = known_issues.judge_test(TASK, ok, items, [], known_issues.read())
    if not ok and line.startswith("FAIL") and line.strip() == f"FAIL  {TASK}":
        line = f"{line}: {items[0]}"
    print(line if not ok or failed else f"{line} (REQ_W {args.req_w}, RSP_W {args.rsp_w})")
    for text in details:
        print(f"      {text}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
