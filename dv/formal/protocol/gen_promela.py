#!/usr/bin/env python3
"""Write the Promela model of the directory protocol defined by the rule table.

Reads the rule table source rtl/protocol/ehn_pe_rules.txt (the table of doc/protocol.rst, the
same file the protocol engine's constant table is generated from) and the encodings in
rtl/include/ehn_defs.vh, and writes one Promela model for SPIN: the home side is the rule table
(first matching row, its actions), generated here row by row; the clients, the networks and the
checks are the hand-written text of ehn_protocol.pml next to this file, written from
doc/protocol.rst ("Client behaviour on snoops") and doc/coherent_port.rst (ordering rules).

The parser here is independent of rtl/protocol/gen_pe_rules.py: it reads the notation of
doc/protocol.rst. A section, a column or an action it does not know is an error that names the
row: the model is not written and the check fails.

Usage: gen_promela.py --mode MESI|MOESI|MESIF --out FILE [--lines N] [--mesi N] [--rc N]
                      [--budget N] [--rc-budget N] [--ways N] [--vic-res N] [--mesi-atomic]
                      [--illegal] [--map FILE]
                      [--rules FILE] [--defs FILE]
Python 3 standard library only.
"""

import argparse
import json
import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
RULES_PATH = os.path.join(ROOT, "rtl", "protocol", "ehn_pe_rules.txt")
DEFS_PATH = os.path.join(ROOT, "rtl", "include", "ehn_defs.vh")
TEMPLATE_PATH = os.path.join(HERE, "ehn_protocol.pml")
RULES_REL = "rtl/protocol/ehn_pe_rules.txt"

MODES = ("MESI", "MOESI", "MESIF")
CLASSES = ("MESI", "RC")
SECTIONS = {"dir": 5, "msg": 5, "snp": 5, "cli": 4}
PUT_ALL = ("PutS", "PutE", "PutM", "PutO")
# Message and directory-state names the hand-written model uses; the table must define them.
MODEL_MSGS = ("GetS", "GetM", "PutS", "PutE", "PutM", "PutO", "GetV", "PutV", "ATOMIC")
MODEL_DIRS = ("I", "S", "EM", "O", "F")
OWNER_DIRS = ("EM", "O", "F")
BUSY_DIRS = ("BS", "BE", "BO")         # busy forms of S (and F without BF), EM, O (a victim way)
BUSY_F = "BF"                          # busy form of F, where the table has it (MESIF)
GRANTS = ("S", "E", "M", "F", "V", "none")
SHARER_OPS = {"keep": "SH_KEEP", "+r": "SH_ADD", "-r": "SH_DEL", "=r": "SH_ONLY",
              "clr": "SH_CLR"}
OWNER_OPS = {"keep": "OWN_KEEP", "r": "OWN_REQ", "none": "OWN_NONE"}


class TableError(Exception):
    pass


def read_defs(path):
    """localparam NAME = value; lines of ehn_defs.vh (sized or plain decimal literals)."""
    defs = {}
    pat = re.compile(r"^\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    lit = re.compile(r"^\d+'([bdh])([0-9a-fA-F_]+)$")
    with open(path, encoding="ascii") as f:
        for line in f:
            m = pat.match(line)
            if not m:
                continue
            val = m.group(2).strip()
            lm = lit.match(val)
            if lm:
                base = {"b": 2, "d": 10, "h": 16}[lm.group(1)]
                defs[m.group(1)] = int(lm.group(2).replace("_", ""), base)
            elif re.match(r"^\d+$", val):
                defs[m.group(1)] = int(val)
    return defs


def read_table(path, defs):
    """Sections [dir] [msg] [snp] [cli] [rows]; rows continue on lines starting with a blank."""
    sec = {name: [] for name in list(SECTIONS) + ["rows"]}
    cur = None
    with open(path, encoding="ascii") as f:
        for num, raw in enumerate(f, 1):
            line = raw.split("#", 1)[0].rstrip()
            if not line.strip():
                continue
            where = "%s:%d" % (RULES_REL, num)
            m = re.match(r"^\[(\w+)\]$", line.strip())
            if m:
                cur = m.group(1)
                if cur not in sec:
                    raise TableError("%s: section [%s] is not understood by the model" %
                                     (where, cur))
                continue
            if cur is None:
                raise TableError("%s: text before the first section" % where)
            if cur == "rows":
                if line[0] in " \t":
                    if not sec["rows"]:
                        raise TableError("%s: continuation before any row" % where)
                    sec["rows"][-1]["act"] += " " + line.strip()
                    continue
                parts = line.split(None, 8)
                if len(parts) != 9:
                    raise TableError("%s: a row has name, mode, class, message, state, H, W, "
                                     "X and actions" % where)
                sec["rows"].append(dict(zip(
                    ("name", "mode", "cls", "msg", "state", "h", "w", "x", "act"), parts),
                    where=where))
                continue
            words = line.split()
            if len(words) != SECTIONS[cur]:
                raise TableError("%s: [%s] lines have %d columns" % (where, cur, SECTIONS[cur]))
            entry = {"name": words[0]}
            if cur in ("dir", "msg", "snp"):
                if words[1] not in defs:
                    raise TableError("%s: %s is not defined in rtl/include/ehn_defs.vh" %
                                     (where, words[1]))
                entry["val"] = defs[words[1]]
            sec[cur].append(entry)
    for name in MODEL_MSGS:
        if name not in {m["name"] for m in sec["msg"]}:
            raise TableError("[msg] lacks %s, which the client model sends" % name)
    for name in MODEL_DIRS:
        if name not in {d["name"] for d in sec["dir"]}:
            raise TableError("[dir] lacks %s, which the model's directory uses" % name)
    if not sec["rows"]:
        raise TableError("%s: no rows" % RULES_REL)
    return sec


def value_set(text, names, width, where, what):
    """Encodings of a field written as -, any, a name, Put*, a comma list or a range."""
    if text in ("-", "any"):
        return None                       # matches anything
    vals = set()
    for item in text.split(","):
        if item == "Put*" and what == "message":
            vals |= {names[p] for p in PUT_ALL}
        elif item in names:
            vals.add(names[item])
        elif re.match(r"^\d+-\d+$", item):
            lo, hi = (int(v) for v in item.split("-"))
            if lo > hi or hi >= (1 << width):
                raise TableError("%s: bad %s range %s" % (where, what, item))
            vals |= set(range(lo, hi + 1))
        elif re.match(r"^\d+$", item) and int(item) < (1 << width):
            vals.add(int(item))
        else:
            raise TableError("%s: %s '%s' is not understood by the model" % (where, what, item))
    return vals


def parse_actions(text, where, dirs):
    """The action notation of doc/protocol.rst (Rule table)."""
    act = {"err": 0, "ns": None, "own": "keep", "sh": "keep", "dsrc": "none", "fwd": "none",
           "inv": "none", "rsp": "none", "grant": None, "wr": 0, "drop": 0, "wb": 0, "cmp": 0}
    items = [i.strip() for i in text.split(";") if i.strip()]
    if items == ["illegal"]:
        act["err"] = 1
        return act
    head = [t.strip() for t in items[0].split(",")]
    if head[0] != "keep" and head[0] not in dirs:
        raise TableError("%s: the actions must start with the next state, not '%s'" %
                         (where, head[0]))
    act["ns"] = None if head[0] == "keep" else head[0]
    own = None
    sh = None
    rest = head[1:]
    for pos, tok in enumerate(rest):
        if tok.startswith("owner "):
            val = tok.split(None, 1)[1]
            if val not in OWNER_OPS or own is not None:
                raise TableError("%s: owner action '%s' is not understood" % (where, tok))
            own = val
        elif tok in SHARER_OPS:
            # "O, keep, +r": a bare keep written before the sharer action is the owner's.
            if tok == "keep" and own is None and sh is None and pos + 1 < len(rest):
                own = "keep"
            elif sh is None:
                sh = tok
            else:
                raise TableError("%s: two sharer actions" % where)
        else:
            raise TableError("%s: directory action '%s' is not understood" % (where, tok))
    if act["ns"] == "I":
        # DIR_I: no client holds the line, the way is empty.
        if own not in (None, "none") or sh not in (None, "clr"):
            raise TableError("%s: next state I with an owner or sharers" % where)
        own, sh = "none", "clr"
    act["own"] = own if own is not None else "keep"
    act["sh"] = sh if sh is not None else "keep"
    for item in items[1:]:
        if item in ("FGS", "FGM"):
            if act["fwd"] != "none":
                raise TableError("%s: two forwards" % where)
            act["fwd"] = item
        elif item == "Inv others":
            act["inv"] = "others"
        elif item == "Inv others and r":
            act["inv"] = "all"
        elif item in ("mem", "owner", "none"):
            act["dsrc"] = item
        elif item in ("wr", "drop", "wb", "cmp"):
            act[item] = 1
        elif item in ("PUT_ACK", "COMP"):
            act["rsp"] = item
        elif re.match(r"^(DATA|GRANT) \S+$", item):
            kind, grant = item.split()
            if grant not in GRANTS:
                raise TableError("%s: grant '%s' is not understood" % (where, grant))
            act["rsp"], act["grant"] = kind, grant
        else:
            raise TableError("%s: action '%s' is not understood by the model" % (where, item))
    return act


def has_evict(sec):
    """The table defines back-invalidation: the EVICT message and the busy directory states."""
    msgs = {m["name"] for m in sec["msg"]}
    dirs = {d["name"] for d in sec["dir"]}
    if "EVICT" not in msgs:
        return False
    missing = [b for b in BUSY_DIRS if b not in dirs]
    if missing:
        raise TableError("[msg] has EVICT but [dir] lacks %s" % ", ".join(missing))
    return True


def cond_of(var, vals):
    if vals is None:
        return None
    return "(" + " || ".join("%s == %d" % (var, v) for v in sorted(vals)) + ")"


def build_rows(sec, defs, mode):
    dirs = {d["name"]: d["val"] for d in sec["dir"]}
    msgs = {m["name"]: m["val"] for m in sec["msg"]}
    cls_val = {c: defs["CLASS_" + c] for c in CLASSES}
    out = []
    seen = set()
    for row in sec["rows"]:
        where = "%s (row %s)" % (row["where"], row["name"])
        if row["name"] in seen:
            raise TableError("%s: row name used twice" % where)
        seen.add(row["name"])
        if row["mode"] == "any":
            modes = set(MODES)
        else:
            modes = set(row["mode"].split(","))
            if not modes <= set(MODES):
                raise TableError("%s: mode '%s' is not understood" % (where, row["mode"]))
        if row["cls"] == "any":
            clss = None
        elif row["cls"] in cls_val:
            clss = {cls_val[row["cls"]]}
        else:
            raise TableError("%s: class '%s' is not understood" % (where, row["cls"]))
        mset = value_set(row["msg"], msgs, defs["CCP_REQ_OPC_W"], where, "message")
        sset = value_set(row["state"], dirs, defs["DIR_ST_W"], where, "state")
        rel = {}
        for r in ("h", "w", "x"):
            if row[r] not in ("-", "0", "1"):
                raise TableError("%s: relation %s is '%s', not 0, 1 or -" %
                                 (where, r.upper(), row[r]))
            rel[r] = None if row[r] == "-" else int(row[r])
        act = parse_actions(row["act"], where, dirs)
        if act["ns"] in BUSY_DIRS + (BUSY_F,):
            raise TableError("%s: a row that writes the busy state %s is not expressible in the "
                             "model (a way becomes busy only as a victim)" % (where, act["ns"]))
        conds = [c for c in (cond_of("cls", clss), cond_of("msg", mset),
                             cond_of("st", sset)) if c]
        for r in ("h", "w", "x"):
            if rel[r] is not None:
                conds.append("(%s == %d)" % (r, rel[r]))
        out.append({"name": row["name"], "where": row["where"], "in_mode": mode in modes,
                    "cond": " && ".join(conds) if conds else "true", "act": act})
    return out


def action_stmt(act, defs):
    """Promela assignments of the action variables for one row."""
    if act["err"]:
        return "a_err = 1"
    dsrc = {"none": "DSRC_NONE", "mem": "DSRC_MEM", "owner": "DSRC_OWNER"}[act["dsrc"]]
    fwd = {"none": "FWD_NONE", "FGS": "SNP_FWD_GETS", "FGM": "SNP_FWD_GETM"}[act["fwd"]]
    inv = {"none": "INV_NONE", "others": "INV_OTHERS", "all": "INV_ALL"}[act["inv"]]
    rsp = {"none": "RSP_NONE", "DATA": "RSP_DATA", "GRANT": "RSP_GRANT",
           "PUT_ACK": "RSP_PUT_ACK", "COMP": "RSP_COMP"}[act["rsp"]]
    grant = "GRANT_" + act["grant"].upper() if act["grant"] else "0"
    ns = "NS_KEEP" if act["ns"] is None else "DIR_" + act["ns"]
    parts = ["a_err = 0", "a_ns = %s" % ns, "a_own = %s" % OWNER_OPS[act["own"]],
             "a_sh = %s" % SHARER_OPS[act["sh"]], "a_dsrc = %s" % dsrc, "a_fwd = %s" % fwd,
             "a_inv = %s" % inv, "a_rsp = %s" % rsp, "a_grant = %s" % grant,
             "a_wr = %d" % act["wr"], "a_drop = %d" % act["drop"], "a_wb = %d" % act["wb"],
             "a_cmp = %d" % act["cmp"]]
    return "; ".join(parts)


def render(sec, defs, rows, args):
    L = []
    a = L.append
    a("/* ehn_protocol model, directory mode %s." % args.mode)
    a(" * GENERATED FILE: DO NOT EDIT. Written by dv/formal/protocol/gen_promela.py from")
    a(" * %s (the rule table of doc/protocol.rst), the encodings of" % RULES_REL)
    a(" * rtl/include/ehn_defs.vh and the hand-written model dv/formal/protocol/ehn_protocol.pml.")
    a(" */")
    a("#define MODE_%s 1" % args.mode)
    a("#define MODE PROTO_%s" % args.mode)
    a("#define NLINES %d" % args.lines)
    a("#define NMESI %d" % args.mesi)
    a("#define NCLI %d" % (args.mesi + args.rc))
    a("#define BUDGET %d" % args.budget)
    a("#define BUDGET_RC %d" % (args.budget if args.rc_budget is None else args.rc_budget))
    a("#define MESI_ATOMIC %d" % (1 if args.mesi_atomic else 0))
    a("#define ILLEGAL %d" % (1 if args.illegal else 0))
    for name in ("PROTO_MESI", "PROTO_MOESI", "PROTO_MESIF", "CLASS_MESI", "CLASS_RC",
                 "SNP_FWD_GETS", "SNP_FWD_GETM", "SNP_INV", "GRANT_S", "GRANT_E", "GRANT_M",
                 "GRANT_F", "GRANT_V", "GRANT_NONE"):
        a("#define %s %d" % (name, defs[name]))
    for d in sec["dir"]:
        a("#define DIR_%s %d" % (d["name"], d["val"]))
    for m in sec["msg"]:
        a("#define MSG_%s %d" % (m["name"].upper(), m["val"]))
    a("#define NROWS %d" % len(rows))
    a("")
    a("/* The home's choices: a waiting request of a line not in a transaction, or an answer;")
    a(" * PICK_* chooses among the enabled (client, line) pairs, so each handler is expanded")
    a(" * once. */")
    ncli = args.mesi + args.rc
    pairs = [(c, l) for c in range(ncli) for l in range(args.lines)]
    install = getattr(args, "evict_flow", "wait") == "install"
    # install flow: a request of a victim line waits in its chain behind the victim entry
    # until the EVICT has emptied it (the victim line is visible to the address CAM)
    req_fmt = ("rq_msg[IX(%d, %d)] != MSG_NONE && !w_set[IX(%d, %d)] && !t_busy[%d]" +
               (" && !d_busy[%d]" if install else ""))
    kinds = [("REQ", req_fmt),
             ("IA", "ch_ia[IX(%d, %d)]"), ("SNP", "ch_snp[IX(%d, %d)] != ANS_NONE"),
             ("CA", "ch_ca[IX(%d, %d)]")]
    for kind, fmt in kinds:
        conds = []
        for c, l in pairs:
            if kind == "REQ":
                conds.append(fmt % ((c, l, c, l, l, l) if install else (c, l, c, l, l)))
            else:
                conds.append(fmt % (c, l))
        a("#define ANY_%s (%s)" % (kind, " || ".join("(%s)" % x for x in conds)))
        a("#define PICK_%s \\" % kind)
        a("  if \\")
        for (c, l), x in zip(pairs, conds):
            a("  :: %s -> hc = %d; hl = %d \\" % (x, c, l))
        a("  fi")
    a("")
    lines = range(args.lines)
    a("/* Eviction: one set of NWAYS ways holds every line; VIC_RES victim entries. */")
    a("#define NWAYS %d" % args.ways)
    a("#define VIC_RES %d" % args.vic_res)
    a("#define EVICT_INSTALL %d" % (1 if install else 0))
    if install:
        # a victim line's way holds the new line: a busy line holds no way
        a("#define OCCUPIED (%s)" % " + ".join("(d_st[%d] != DIR_I && !d_busy[%d])" % (l, l)
                                               for l in lines))
    else:
        a("#define OCCUPIED (%s)" % " + ".join("(d_st[%d] != DIR_I)" % l for l in lines))
    if has_evict(sec):
        a("#define EVICT_COUNT (%s)" % " + ".join(
            "ev_pend[%d] + (t_busy[%d] && t_msg[%d] == MSG_EVICT)" % (l, l, l) for l in lines))
        if any(d["name"] == BUSY_F for d in sec["dir"]):
            # the table keeps the forwarder of a busy F way (DIR_BF; its code may be shared
            # with DIR_BO, which names the busy O way of the modes that have O)
            a("#define BUSY_FORM(s) ((s) == DIR_EM -> DIR_BE : ((s) == DIR_O -> DIR_BO : "
              "((s) == DIR_F -> DIR_BF : DIR_BS)))")
        else:
            a("#define BUSY_FORM(s) ((s) == DIR_EM -> DIR_BE : ((s) == DIR_O -> DIR_BO : "
              "DIR_BS))")
        a("#define ANY_EV (%s)" % " || ".join("(ev_pend[%d] > 0 && !t_busy[%d])" % (l, l)
                                              for l in lines))
        a("#define PICK_EV \\")
        a("  if \\")
        for l in lines:
            a("  :: ev_pend[%d] > 0 && !t_busy[%d] -> hl = %d \\" % (l, l, l))
        a("  fi")
        a("#define PICK_VICTIM(l) \\")
        a("  if \\")
        for l in lines:
            a("  :: (l) != %d && d_st[%d] != DIR_I && !d_busy[%d] && EVICT_COUNT < VIC_RES -> "
              "hv = %d \\" % (l, l, l, l))
        a("  :: else -> hv = NOLINE \\")
        a("  fi")
    else:
        # No EVICT rows: the set never fills (NWAYS = NLINES, checked in main).
        a("#define MSG_EVICT 254")
        a("#define BUSY_FORM(s) (s)")
        a("#define ANY_EV false")
        a("#define PICK_EV skip")
        a("#define PICK_VICTIM(l) hv = NOLINE")
    a("")
    a("#define CLIENT_LINES(f, me) %s" %
      " ".join(":: f(me, %d)" % l for l in range(args.lines)))
    copies = ["mem[l]", "t_fval[l]", "t_pval[l]"]
    for c in range(ncli):
        for v in ("rq_val", "rs_v", "ch_sv", "c_dv"):
            copies.append("%s[IX(%d, l)]" % (v, c))
    a("#define OTHER_COPY(l) (%s)" % " || ".join(copies))
    a("#define CVAL_SUM(l) (%s)" % " + ".join("c_val[IX(%d, l)]" % c for c in range(ncli)))
    a("")
    head = L
    L = []
    a = L.append
    # Row use: the first match of each row prints one line during the search (C code outside
    # the state vector, so it adds no states); run_spin.py reads them from pan's output.
    a("c_decl {")
    a("  static unsigned char ehn_row_seen[%d];" % len(rows))
    a("  static void ehn_row_matched(int r, const char *name) {")
    a("    if (!ehn_row_seen[r]) { ehn_row_seen[r] = 1; printf(\"ROW-MATCHED %s\\n\", name); }")
    a("  }")
    a("}")
    a("")
    a("/* First matching row of the table (doc/protocol.rst, Rule table); NOROW if none. One")
    a(" * line per row; the match is recorded (ehn_row_matched). */")
    a("inline match_row(cls, msg, st, h, w, x) {")
    a("  row = NOROW;")
    for i, r in enumerate(rows):
        if not r["in_mode"]:
            continue
        a("  if :: row == NOROW && %s -> row = %d; c_code { ehn_row_matched(%d, \"%s\"); } "
          ":: else -> skip fi;" % (r["cond"], i, i, r["name"]))
    a("}")
    a("")
    a("/* The actions of a row. */")
    a("inline load_action(row) {")
    a("  if")
    for i, r in enumerate(rows):
        if not r["in_mode"]:
            continue
        a("  :: row == %d -> %s /* %s */" % (i, action_stmt(r["act"], defs), r["name"]))
    a("  fi")
    a("}")
    a("")
    a("inline row_name(row) {")
    a("  if")
    for i, r in enumerate(rows):
        if r["in_mode"]:
            a("  :: row == %d -> printf(\"row %s\\n\")" % (i, r["name"]))
    a("  :: else -> printf(\"row %d\\n\", row)")
    a("  fi")
    a("}")
    a("")
    with open(TEMPLATE_PATH, encoding="ascii") as f:
        tmpl = f.read()
    marker = "/* @RULES@ */\n"
    if tmpl.count(marker) != 1:
        raise TableError("%s: no single rules marker" % TEMPLATE_PATH)
    before, after = tmpl.split(marker)
    text = "\n".join(head) + "\n" + before + "\n".join(L) + "\n" + after
    rmap = {"rows": [r["name"] for r in rows],
            "rows_in_mode": [r["name"] for r in rows if r["in_mode"]],
            "rows_other_modes": [r["name"] for r in rows if not r["in_mode"]],
            }
    return text, rmap


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--mode", required=True, choices=MODES)
    ap.add_argument("--out", required=True)
    ap.add_argument("--map", help="write the row-to-line map (JSON) here")
    ap.add_argument("--lines", type=int, default=1, choices=(1, 2))
    ap.add_argument("--mesi", type=int, default=2)
    ap.add_argument("--rc", type=int, default=1)
    ap.add_argument("--budget", type=int, default=3)
    ap.add_argument("--rc-budget", type=int, help="requests per RC client (default --budget)")
    ap.add_argument("--ways", type=int, help="ways of the one set (default: one per line)")
    ap.add_argument("--vic-res", type=int, default=2, help="victim entries (edge-pair: 2)")
    ap.add_argument("--evict-flow", default="wait", choices=("wait", "install"),
                    help="wait: the evicting miss waits for a way-free event and looks up "
                         "again; install: the new line takes the victim's way in the same "
                         "update and the victim line waits for its EVICT")
    ap.add_argument("--defs", default=DEFS_PATH,
                    help="encodings (default rtl/include/ehn_defs.vh)")
    ap.add_argument("--rules", default=RULES_PATH,
                    help="rule table source (default %s)" % RULES_REL)
    ap.add_argument("--mesi-atomic", action="store_true",
                    help="MESI-class clients also send ATOMIC from I, S and F")
    ap.add_argument("--illegal", action="store_true",
                    help="one request in the run that no client of its class may send in the "
                         "mode (a MESI-class PutO where the mode has no O, a GetS from a "
                         "release-consistency client); it must meet an illegal row")
    args = ap.parse_args()
    if args.mesi + args.rc > 8 or args.mesi < 1:
        print("gen_promela: error: 1 to 8 clients, at least one MESI-class", file=sys.stderr)
        return 1
    try:
        defs = read_defs(args.defs)
        sec = read_table(args.rules, defs)
        rows = build_rows(sec, defs, args.mode)
        if args.ways is None:
            args.ways = args.lines
        if args.ways < 1 or args.ways > args.lines:
            raise TableError("--ways must be 1 to --lines")
        if args.ways < args.lines and not has_evict(sec):
            raise TableError("%s has no EVICT message and busy states: a set with fewer ways "
                             "than lines cannot be modelled" % RULES_REL)
        text, rmap = render(sec, defs, rows, args)
    except (TableError, KeyError, OSError) as exc:
        print("gen_promela: error: %s" % exc, file=sys.stderr)
        return 1
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w", encoding="ascii") as f:
        f.write(text)
    if args.map:
        with open(args.map, "w", encoding="ascii") as f:
            json.dump(rmap, f, indent=1)
    print("gen_promela: %d rows (%d in mode %s) -> %s" %
          (len(rows), len(rmap["rows_in_mode"]), args.mode, args.out))
    return 0


if __name__ == "__main__":
    sys.exit(main())
