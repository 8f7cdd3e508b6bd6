#!/usr/bin/env python3
"""Write rtl/protocol/ehn_pe_rules.vh, the protocol engine's constant rule table.

Reads rtl/protocol/ehn_pe_rules.txt (the rule table of doc/protocol.rst) and the encodings in
rtl/include/ehn_defs.vh. Each row becomes one or more key/mask/action rows: a field that
matches a set of values is covered by cubes (value/mask pairs), and the cross product of the
fields' cubes gives the rows. The rows keep the order of the source, so the first match in row
order is the first match in the source.

The generator checks that every key (mode 0-2, both classes, all states, opcodes and
relations) matches a row, that the expanded rows give the same first match as the source rows
for every key, and that the actions are consistent (for example a forward only from a state
with an owner). It fails with a message naming the row otherwise.

Usage: python3 rtl/protocol/gen_pe_rules.py [--check]
  --check   do not write; exit 1 if the committed include differs from what would be written.
Python 3 standard library only.
"""

import argparse
import itertools
import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
RULES_PATH = os.path.join(HERE, "ehn_pe_rules.txt")
DEFS_PATH = os.path.join(ROOT, "rtl", "include", "ehn_defs.vh")
OUT_PATH = os.path.join(HERE, "ehn_pe_rules.vh")
RULES_REL = "rtl/protocol/ehn_pe_rules.txt"
DEFS_REL = "rtl/include/ehn_defs.vh"
SELF_REL = "rtl/protocol/gen_pe_rules.py"

PERM = {"None": "ABS_OP_NONE", "Rd": "ABS_OP_RD", "Wr": "ABS_OP_WR", "RdWr": "ABS_OP_RDWR"}
DATA = {"NP": "ABS_DATA_NP", "clean": "ABS_DATA_CLEAN", "dirty": "ABS_DATA_DIRTY"}
COH = {"co": "ABS_CO", "nco": "ABS_NCO"}

MODES = {"MESI": "PROTO_MESI", "MOESI": "PROTO_MOESI", "MESIF": "PROTO_MESIF"}
CLASSES = {"MESI": "CLASS_MESI", "RC": "CLASS_RC"}
GRANTS = {"S": "GRANT_S", "E": "GRANT_E", "M": "GRANT_M", "F": "GRANT_F", "V": "GRANT_V",
          "none": "GRANT_NONE"}
PUT_ALL = ["PutS", "PutE", "PutM", "PutO"]
PUT_DATA = ["PutM", "PutO"]           # Puts that carry data (drop applies to these)
OWNER_STATES = ["EM", "O", "F", "BE", "BO", "BF"]  # states with an owner (or forwarder) field

# Action encodings that exist only inside the engine.
OWN = {"keep": 0, "r": 1, "none": 2}
SH = {"keep": 0, "+r": 1, "-r": 2, "=r": 3, "clr": 4}
INV_NONE, INV_OTHERS, INV_OTHERS_FWD, INV_ALL = 0, 1, 2, 3


class RuleError(Exception):
    pass


# ----------------------------------------------------------------------------------------------
# Encodings from ehn_defs.vh
# ----------------------------------------------------------------------------------------------
def parse_defs(path):
    defs = {}
    pat = re.compile(r"^\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    lit = re.compile(r"^(\d+)'([bdh])([0-9a-fA-F_]+)$")
    with open(path, encoding="ascii") as f:
        for line in f:
            m = pat.match(line)
            if not m:
                continue
            name, val = m.group(1), m.group(2).strip()
            lm = lit.match(val)
            if lm:
                base = {"b": 2, "d": 10, "h": 16}[lm.group(2)]
                defs[name] = int(lm.group(3).replace("_", ""), base)
            elif re.match(r"^\d+$", val):
                defs[name] = int(val)
    return defs


# ----------------------------------------------------------------------------------------------
# Source file
# ----------------------------------------------------------------------------------------------
def tuple_of(words, where):
    perm, data, coh = words
    if perm not in PERM or data not in DATA or coh not in COH:
        raise RuleError("%s: bad tuple <%s, %s, %s>" % (where, perm, data, coh))
    return (perm, data, coh)


def read_source(path, defs):
    sections = {"dir": [], "msg": [], "snp": [], "cli": [], "rows": []}
    cur = None
    rows = sections["rows"]
    with open(path, encoding="ascii") as f:
        for num, raw in enumerate(f, 1):
            line = raw.split("#", 1)[0].rstrip()
            if not line.strip():
                continue
            where = "%s:%d" % (RULES_REL, num)
            m = re.match(r"^\[(\w+)\]$", line.strip())
            if m:
                cur = m.group(1)
                if cur not in sections:
                    raise RuleError("%s: unknown section [%s]" % (where, cur))
                continue
            if cur is None:
                raise RuleError("%s: text before the first section" % where)
            if cur == "rows" and line[0] in " \t":
                if not rows:
                    raise RuleError("%s: continuation before any row" % where)
                rows[-1]["act"] += " " + line.strip()
                continue
            words = line.split()
            if cur in ("dir", "msg", "snp"):
                if len(words) != 5:
                    raise RuleError("%s: expected name, encoding and a tuple" % where)
                if words[1] not in defs:
                    raise RuleError("%s: %s is not in %s" % (where, words[1], DEFS_REL))
                sections[cur].append({"name": words[0], "enc": words[1],
                                      "val": defs[words[1]],
                                      "abs": tuple_of(words[2:], where)})
            elif cur == "cli":
                if len(words) != 4:
                    raise RuleError("%s: expected name and a tuple" % where)
                sections[cur].append({"name": words[0], "abs": tuple_of(words[1:], where)})
            else:
                parts = line.split(None, 8)
                if len(parts) != 9:
                    raise RuleError("%s: a row has 8 columns and its actions" % where)
                rows.append({"name": parts[0], "mode": parts[1], "cls": parts[2],
                             "msg": parts[3], "state": parts[4], "h": parts[5],
                             "w": parts[6], "x": parts[7], "act": parts[8].strip(),
                             "where": where})
    return sections


# ----------------------------------------------------------------------------------------------
# Field sets
# ----------------------------------------------------------------------------------------------
def parse_set(text, names, width, where, what):
    """Values (ints) of a field written as -, any, a name, a comma list or a range."""
    full = set(range(1 << width))
    if text in ("-", "any"):
        return full
    vals = set()
    for item in text.split(","):
        if item == "Put*" and what == "message":
            vals |= {names[p] for p in PUT_ALL}
        elif item in names:
            vals.add(names[item])
        elif re.match(r"^\d+-\d+$", item):
            lo, hi = (int(v) for v in item.split("-"))
            if lo > hi or hi >= (1 << width):
                raise RuleError("%s: bad %s range %s" % (where, what, item))
            vals |= set(range(lo, hi + 1))
        elif re.match(r"^\d+$", item) and int(item) < (1 << width):
            vals.add(int(item))
        else:
            raise RuleError("%s: unknown %s '%s'" % (where, what, item))
    return vals


def cubes(vals, width, dont_care):
    """Cover vals with cubes (value, mask) inside vals | dont_care; mask bit 1 = compared."""
    full = (1 << width) - 1
    allowed = set(vals) | set(dont_care)
    cands = []
    for mask in range(1 << width):
        for value in range(1 << width):
            if value & ~mask & full:
                continue
            members = {v for v in range(1 << width) if v & mask == value}
            if members <= allowed:
                cands.append((value, mask, members))
    left = set(vals)
    out = []
    while left:
        best = max(cands, key=lambda c: (len(c[2] & left), len(c[2]), -c[1], -c[0]))
        out.append((best[0], best[1]))
        left -= best[2]
    return sorted(out, key=lambda c: (c[0], c[1]))


# ----------------------------------------------------------------------------------------------
# Actions
# ----------------------------------------------------------------------------------------------
def parse_actions(text, where, dirs):
    act = {"err": 0, "ns_keep": 1, "ns": dirs["I"], "ns_name": "keep", "own": "keep",
           "sh": "keep", "dsrc": "none", "fwd": "none", "inv": "none", "rsp": "none",
           "grant": None, "wr": 0, "drop": 0, "wb": 0, "cmp": 0}
    items = [i.strip() for i in text.split(";") if i.strip()]
    if items == ["illegal"]:
        act["err"] = 1
        return act
    head = [t.strip() for t in items[0].split(",")]
    if head[0] != "keep" and head[0] not in dirs:
        raise RuleError("%s: actions must start with the next state" % where)
    act["ns_name"] = head[0]
    if head[0] != "keep":
        act["ns_keep"] = 0
        act["ns"] = dirs[head[0]]
    own = None
    bare = []
    for tok in head[1:]:
        if tok.startswith("owner "):
            own = tok.split(None, 1)[1]
            if own not in OWN:
                raise RuleError("%s: unknown owner '%s'" % (where, own))
        elif tok in SH:
            bare.append(tok)
        else:
            raise RuleError("%s: unknown directory action '%s'" % (where, tok))
    # doc/protocol.rst writes "O, keep, +r": a bare keep before a sharer operation is the owner.
    if own is None and len(bare) == 2 and bare[0] == "keep":
        own = "keep"
        bare = bare[1:]
    if len(bare) > 1:
        raise RuleError("%s: more than one sharer operation" % where)
    sh = bare[0] if bare else None
    if head[0] == "I":
        if own not in (None, "none") or sh not in (None, "clr"):
            raise RuleError("%s: next state I keeps no owner and no sharers" % where)
        own, sh = "none", "clr"
    if own is None:
        # A state without an owner field (S) stores none; the others keep it.
        own = "none" if head[0] == "S" else "keep"
    act["own"] = own
    act["sh"] = sh if sh is not None else "keep"
    for item in items[1:]:
        if item in ("FGS", "FGM"):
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
        elif re.match(r"^(DATA|GRANT) \w+$", item):
            kind, grant = item.split()
            if grant not in GRANTS:
                raise RuleError("%s: unknown grant '%s'" % (where, grant))
            act["rsp"], act["grant"] = kind, grant
        else:
            raise RuleError("%s: unknown action '%s'" % (where, item))
    return act


def check_actions(row, act, states, msgs):
    where = row["where"]
    if act["err"]:
        return
    if act["dsrc"] == "owner" and act["fwd"] == "none":
        raise RuleError("%s: data from the owner needs a forward" % where)
    if act["fwd"] != "none" and not states <= set(OWNER_STATES):
        raise RuleError("%s: a forward needs a state with an owner" % where)
    if act["rsp"] in ("DATA", "GRANT") and act["grant"] is None:
        raise RuleError("%s: DATA and GRANT carry a grant" % where)
    if act["rsp"] == "DATA" and act["dsrc"] == "none":
        raise RuleError("%s: DATA needs a data source" % where)
    if act["drop"] and act["wr"]:
        raise RuleError("%s: wr and drop together" % where)
    if act["own"] == "r" and row["cls"] != "MESI":
        raise RuleError("%s: only a MESI-class requester becomes owner" % where)


# ----------------------------------------------------------------------------------------------
# Expansion
# ----------------------------------------------------------------------------------------------
class Layout:
    def __init__(self, defs):
        self.defs = defs
        # Key, most significant field first.
        self.key = [("MODE", defs["PROTO_W"]), ("CLASS", defs["CLASS_W"]),
                    ("STATE", defs["DIR_ST_W"]), ("MSG", defs["CCP_REQ_OPC_W"]),
                    ("H", 1), ("W", 1), ("X", 1)]
        # Action, least significant field first.
        self.act = [("ERR", 1), ("NS_KEEP", 1), ("NS", defs["DIR_ST_W"]), ("OWN", 2),
                    ("SH", 3), ("UPD", 1), ("ALLOC", 1), ("DSRC", defs["DSRC_W"]),
                    ("FWD", defs["SNPK_W"]), ("INV", 2), ("RSP", defs["RSPK_W"]),
                    ("GRANT", defs["CCP_GRANT_W"]), ("ACK", 1), ("WR", 1), ("DROP", 1),
                    ("WB", 1), ("CMP", 1)]
        self.key_w = sum(w for _, w in self.key)
        self.act_w = sum(w for _, w in self.act)
        self.key_lsb = {}
        pos = self.key_w
        for name, width in self.key:
            pos -= width
            self.key_lsb[name] = pos
        self.act_lsb = {}
        pos = 0
        for name, width in self.act:
            self.act_lsb[name] = pos
            pos += width
        self.key_width = dict(self.key)
        self.act_width = dict(self.act)

    def pack_key(self, fields):
        word = 0
        for name, _ in self.key:
            word |= fields[name] << self.key_lsb[name]
        return word

    def pack_act(self, fields):
        word = 0
        for name, width in self.act:
            val = fields[name]
            if val >= (1 << width):
                raise RuleError("action field %s value %d too wide" % (name, val))
            word |= val << self.act_lsb[name]
        return word

    def bin_fields(self, word, fields, total):
        """Binary literal with an underscore between fields (fields most significant first)."""
        bits = format(word, "0%db" % total)
        out = []
        pos = 0
        for _, width in fields:
            out.append(bits[pos:pos + width])
            pos += width
        return "%d'b%s" % (total, "_".join(out))


def expand(src, defs, lay):
    dirs = {d["name"]: d["val"] for d in src["dir"]}
    msgs = {m["name"]: m["val"] for m in src["msg"]}
    dir_by_val = {}
    for d in src["dir"]:   # a shared encoding is named by all its names, tuple of the first
        if d["val"] in dir_by_val:
            first = dir_by_val[d["val"]]
            dir_by_val[d["val"]] = dict(first, name=first["name"] + "/" + d["name"])
        else:
            dir_by_val[d["val"]] = d
    msg_by_val = {m["val"]: m for m in src["msg"]}
    modes = {k: defs[v] for k, v in MODES.items()}
    classes = {k: defs[v] for k, v in CLASSES.items()}
    mode_w = lay.key_width["MODE"]
    mode_dc = set(range(1 << mode_w)) - set(modes.values())   # reserved mode, matched as MESI
    mode_any = set(modes.values())
    logical = []
    physical = []
    names = set()
    for row in src["rows"]:
        where = row["where"]
        if row["name"] in names:
            raise RuleError("%s: row %s appears twice" % (where, row["name"]))
        names.add(row["name"])
        mode_set = mode_any if row["mode"] == "any" else \
            parse_set(row["mode"], modes, mode_w, where, "mode")
        cls_set = parse_set(row["cls"], classes, lay.key_width["CLASS"], where, "class")
        msg_set = parse_set(row["msg"], msgs, lay.key_width["MSG"], where, "message")
        st_set = parse_set(row["state"], dirs, lay.key_width["STATE"], where, "state")
        rel = {}
        for r in ("h", "w", "x"):
            if row[r] not in ("-", "0", "1"):
                raise RuleError("%s: relation %s must be 0, 1 or -" % (where, r.upper()))
            rel[r] = {0, 1} if row[r] == "-" else {int(row[r])}
        act = parse_actions(row["act"], where, dirs)
        st_names = {n for n, v in dirs.items() if v in st_set}
        check_actions(row, act, st_names if st_set <= set(dirs.values()) else {"?"}, msg_set)
        entry = {"row": row, "mode": mode_set, "cls": cls_set, "msg": msg_set, "st": st_set,
                 "rel": rel, "act": act, "idx": len(logical)}
        logical.append(entry)
        # drop applies only to the Puts that carry data: split the message set on it.
        groups = [(msg_set, act["drop"])]
        if act["drop"]:
            data_msgs = {msgs[p] for p in PUT_DATA}
            groups = [(msg_set - data_msgs, 0), (msg_set & data_msgs, 1)]
        for gmsgs, drop in groups:
            if not gmsgs:
                continue
            f = {}
            f["rsp"] = act["rsp"]
            ack = 1 if act["rsp"] in ("DATA", "GRANT") else 0
            if ack and msgs["ATOMIC"] in gmsgs:
                if gmsgs != {msgs["ATOMIC"]}:
                    raise RuleError("%s: ATOMIC shares a row with other messages" % where)
                ack = 0   # the home collects the Inv-Acks of an atomic itself
            inv = {"none": INV_NONE, "others": INV_OTHERS, "all": INV_ALL}[act["inv"]]
            if inv == INV_OTHERS and act["fwd"] != "none":
                inv = INV_OTHERS_FWD
            ns_valid = (not act["ns_keep"]) and act["ns"] != dirs["I"]
            upd = not (act["ns_keep"] and act["own"] == "keep" and act["sh"] == "keep")
            fields = {
                "ERR": act["err"],
                "NS_KEEP": act["ns_keep"] if not act["err"] else 1,
                "NS": act["ns"] if not act["ns_keep"] else 0,
                "OWN": OWN[act["own"]],
                "SH": SH[act["sh"]],
                "UPD": 1 if (upd and not act["err"]) else 0,
                "ALLOC": 1 if (ns_valid and not act["err"]) else 0,
                "DSRC": defs["DSRC_" + {"none": "NONE", "mem": "MEM",
                                        "owner": "OWNER"}[act["dsrc"]]],
                "FWD": defs["SNPK_" + {"none": "NONE", "FGS": "FWD_GETS",
                                       "FGM": "FWD_GETM"}[act["fwd"]]],
                "INV": inv,
                "RSP": defs["RSPK_" + {"none": "NONE", "DATA": "DATA", "GRANT": "GRANT",
                                       "PUT_ACK": "PUT_ACK", "COMP": "COMP"}[act["rsp"]]],
                "GRANT": defs[GRANTS[act["grant"]]] if act["grant"] else 0,
                "ACK": ack,
                "WR": act["wr"], "DROP": drop, "WB": act["wb"], "CMP": act["cmp"],
            }
            act_word = lay.pack_act(fields)
            fcubes = [
                cubes(mode_set, mode_w, mode_dc),
                cubes(cls_set, lay.key_width["CLASS"], ()),
                cubes(st_set, lay.key_width["STATE"], ()),
                cubes(gmsgs, lay.key_width["MSG"], ()),
                cubes(rel["h"], 1, ()), cubes(rel["w"], 1, ()), cubes(rel["x"], 1, ()),
            ]
            for combo in itertools.product(*fcubes):
                key = {}
                msk = {}
                for (name, _), (val, m) in zip(lay.key, combo):
                    key[name], msk[name] = val, m
                members = {}
                for (name, width), (val, m) in zip(lay.key, combo):
                    members[name] = sorted(v for v in range(1 << width) if v & m == val)
                physical.append({"logical": entry, "key": lay.pack_key(key),
                                 "mask": lay.pack_key(msk), "act": act_word,
                                 "members": members, "drop": drop})
    return logical, physical, dir_by_val, msg_by_val, mode_any


def verify(logical, physical, lay, mode_any):
    """Every key matches; the expanded rows pick the same source row as the source order."""
    unmatched = []
    for mode, cls, st, msg, h, w, x in itertools.product(
            sorted(mode_any), range(2), range(8), range(16), range(2), range(2), range(2)):
        fields = {"MODE": mode, "CLASS": cls, "STATE": st, "MSG": msg, "H": h, "W": w, "X": x}
        key = lay.pack_key(fields)
        want = None
        for e in logical:
            if (mode in e["mode"] and cls in e["cls"] and st in e["st"] and msg in e["msg"]
                    and h in e["rel"]["h"] and w in e["rel"]["w"] and x in e["rel"]["x"]):
                want = e
                break
        got = None
        for p in physical:
            if (key ^ p["key"]) & p["mask"] == 0:
                got = p
                break
        if want is None or got is None:
            unmatched.append(fields)
            continue
        if got["logical"] is not want:
            raise RuleError("expansion picks %s for %s, the source picks %s" %
                            (got["logical"]["row"]["name"], fields, want["row"]["name"]))
    if unmatched:
        raise RuleError("%d keys match no row, first %s" % (len(unmatched), unmatched[0]))


# ----------------------------------------------------------------------------------------------
# Output
# ----------------------------------------------------------------------------------------------
def abs_expr(t):
    return "{%s, %s, %s}" % (PERM[t[0]], DATA[t[1]], COH[t[2]])


def abs_text(t):
    return "<%s, %s, %s>" % t


def wrap_comment(text, indent="//   ", first="// ", width=100):
    words = text.split()
    lines = []
    cur = first
    for wd in words:
        if len(cur) + len(wd) + 1 > width and cur.strip() not in ("//",):
            lines.append(cur.rstrip())
            cur = indent
        cur += wd + " "
    lines.append(cur.rstrip())
    return lines


def flat_table(name, width_expr, items, per_line):
    out = ["localparam [PE_ROWS*%s-1:0] %s = {" % (width_expr, name)]
    rev = list(reversed(items))
    for i in range(0, len(rev), per_line):
        chunk = ", ".join(rev[i:i + per_line])
        sep = "," if i + per_line < len(rev) else ""
        out.append("  " + chunk + sep)
    out.append("};")
    return out


def render(src, logical, physical, dir_by_val, msg_by_val, lay):
    L = []
    a = L.append
    a("// ehn_pe_rules.vh: constant rule table of the protocol engine (ehn_pe).")
    a("// GENERATED FILE: DO NOT EDIT. Written by %s" % SELF_REL)
    a("// from %s (the rule table of doc/protocol.rst) and the encodings" % RULES_REL)
    a("// in %s." % DEFS_REL)
    a("// Regenerate with: python3 %s   (--check compares without writing)." % SELF_REL)
    a("// Included inside a module body after ehn_defs.vh; localparams and constant functions")
    a("// only. Abstract tuples <permission, data state, coherence> are those of SYNAPSE:")
    a("// Decoupling Protocol, Topology, and Policy for Automated Synthesis of Coherence")
    a("// Controllers, Section V-A, as listed in doc/protocol.rst.")
    a("// A module uses a part of these names: the unused-parameter lint is off inside this")
    a("// file only.")
    a("/* verilator lint_off UNUSEDPARAM */")
    a("")
    a("// " + "-" * 93)
    a("// Key: {%s}" % ", ".join(n.lower() for n, _ in lay.key))
    a("// mode is HN_MODE.PROTO with the reserved value matched as MESI; state is DIR_I on a")
    a("// snoop-filter miss; H, W, X are the requester's relations to the entry.")
    a("// A row matches when ((key ^ PE_ROW_KEY[row]) & PE_ROW_MASK[row]) == 0.")
    a("// " + "-" * 93)
    a("localparam PE_KEY_W = %d;" % lay.key_w)
    for name, width in lay.key:
        a("localparam PE_K_%s_LSB = %d;" % (name, lay.key_lsb[name]))
        a("localparam PE_K_%s_W = %d;" % (name, width))
    a("")
    a("// " + "-" * 93)
    a("// Action word, fields from the least significant bit:")
    a("//   ERR      the row is illegal (act_err); nothing else applies")
    a("//   NS_KEEP  the next state is the current state; else NS")
    a("//   OWN      next owner: PE_OWN_KEEP, PE_OWN_REQ (the requester), PE_OWN_NONE")
    a("//   SH       next sharers: keep, +r, -r, =r (only r), clr")
    a("//   UPD      on a hit the way is written (the row changes state, owner or sharers)")
    a("//   ALLOC    the next state is not DIR_I: on a miss a way is allocated")
    a("//   DSRC     data source (DSRC_*), FWD forward to the owner (SNPK_*)")
    a("//   INV      Inv to: none, holders other than r, holders other than r and the forwarded")
    a("//            owner, all holders")
    a("//   RSP      what the requester receives (RSPK_*), GRANT the state granted (GRANT_*)")
    a("//   ACK      the requester is given the number of Inv sent (DATA or GRANT, not ATOMIC)")
    a("//   WR       write the request's data to memory; DROP release it unwritten (PutM, PutO)")
    a("//   WB       write forwarded data to memory when dirty; CMP the requester sends COMP_ACK")
    a("// " + "-" * 93)
    a("localparam PE_ACT_W = %d;" % lay.act_w)
    for name, width in lay.act:
        a("localparam PE_A_%s_LSB = %d;" % (name, lay.act_lsb[name]))
        a("localparam PE_A_%s_W = %d;" % (name, width))
    a("localparam [1:0] PE_OWN_KEEP = 2'd%d;" % OWN["keep"])
    a("localparam [1:0] PE_OWN_REQ = 2'd%d;" % OWN["r"])
    a("localparam [1:0] PE_OWN_NONE = 2'd%d;" % OWN["none"])
    a("localparam [2:0] PE_SH_KEEP = 3'd%d;" % SH["keep"])
    a("localparam [2:0] PE_SH_ADD = 3'd%d;" % SH["+r"])
    a("localparam [2:0] PE_SH_DEL = 3'd%d;" % SH["-r"])
    a("localparam [2:0] PE_SH_ONLY = 3'd%d;" % SH["=r"])
    a("localparam [2:0] PE_SH_CLR = 3'd%d;" % SH["clr"])
    a("localparam [1:0] PE_INV_NONE = 2'd%d;" % INV_NONE)
    a("localparam [1:0] PE_INV_OTHERS = 2'd%d;" % INV_OTHERS)
    a("localparam [1:0] PE_INV_OTHERS_FWD = 2'd%d;" % INV_OTHERS_FWD)
    a("localparam [1:0] PE_INV_ALL = 2'd%d;" % INV_ALL)
    a("")
    a("// " + "-" * 93)
    a("// Abstract tuples {op, data, coh} (ABS_W bits)")
    a("// " + "-" * 93)
    a("// Directory states")
    for d in src["dir"]:
        a("// %s %s" % (d["enc"], abs_text(d["abs"])))
        a("localparam [ABS_W-1:0] PE_ABS_DIR_%s = %s;" % (d["name"], abs_expr(d["abs"])))
    a("// Request messages")
    for m in src["msg"]:
        a("// %s %s" % (m["enc"], abs_text(m["abs"])))
        a("localparam [ABS_W-1:0] PE_ABS_MSG_%s = %s;" % (m["name"].upper(),
                                                          abs_expr(m["abs"])))
    a("// Snoops and their answers")
    for s in src["snp"]:
        a("// %s %s" % (s["enc"], abs_text(s["abs"])))
        a("localparam [ABS_W-1:0] PE_ABS_SNP_%s = %s;" % (s["name"].upper(),
                                                          abs_expr(s["abs"])))
    a("// Client states")
    for c in src["cli"]:
        a("// client %s %s" % (c["name"], abs_text(c["abs"])))
        a("localparam [ABS_W-1:0] PE_ABS_CLI_%s = %s;" % (c["name"], abs_expr(c["abs"])))
    a("")
    a("// Tuple of a directory state (illegal encodings give <None, NP, nco>).")
    a("function [ABS_W-1:0] pe_dir_abs;")
    a("  input [DIR_ST_W-1:0] st;")
    a("  begin")
    a("    case (st)")
    lab_w = max(len(d["enc"]) for d in src["dir"] + [{"enc": "default"}]) + 1
    # An encoding shared by two names (one per directory mode) takes the first one's tuple.
    seen = set()
    for d in src["dir"]:
        if d["val"] in seen:
            continue
        seen.add(d["val"])
        a("      %s pe_dir_abs = PE_ABS_DIR_%s;" % ((d["enc"] + ":").ljust(lab_w), d["name"]))
    a("      %s pe_dir_abs = {ABS_OP_NONE, ABS_DATA_NP, ABS_NCO};" % "default:".ljust(lab_w))
    a("    endcase")
    a("  end")
    a("endfunction")
    a("")
    a("// Tuple of a request message (illegal opcodes give <None, NP, nco>).")
    a("function [ABS_W-1:0] pe_msg_abs;")
    a("  input [CCP_REQ_OPC_W-1:0] opc;")
    a("  begin")
    a("    case (opc)")
    lab_w = max(len(m["enc"]) for m in src["msg"] + [{"enc": "default"}]) + 1
    for m in src["msg"]:
        a("      %s pe_msg_abs = PE_ABS_MSG_%s;" % ((m["enc"] + ":").ljust(lab_w),
                                                m["name"].upper()))
    a("      %s pe_msg_abs = {ABS_OP_NONE, ABS_DATA_NP, ABS_NCO};" % "default:".ljust(lab_w))
    a("    endcase")
    a("  end")
    a("endfunction")
    a("")
    a("// " + "-" * 93)
    a("// Source rows (doc/protocol.rst names), in match order")
    a("// " + "-" * 93)
    idx_w = max(1, (len(logical) - 1).bit_length())
    a("localparam PE_RULES = %d;" % len(logical))
    a("localparam PE_RULE_IDX_W = %d;" % idx_w)
    for e in logical:
        a("localparam [PE_RULE_IDX_W-1:0] PE_RULE_%s = %d;" % (e["row"]["name"], e["idx"]))
    a("")
    a("// " + "-" * 93)
    a("// Table rows. Key fields: mode_class_state_msg_h_w_x. Action fields from the most")
    a("// significant: %s." % "_".join(n for n, _ in reversed(lay.act)))
    a("// " + "-" * 93)
    a("localparam PE_ROWS = %d;" % len(physical))
    a("")
    for i, p in enumerate(physical):
        row = p["logical"]["row"]
        mem = p["members"]
        modes = [n for n, v in MODES.items() if lay.defs[v] in mem["MODE"]]
        cls = [n for n, v in CLASSES.items() if lay.defs[v] in mem["CLASS"]]
        sts = ["%s %s" % (dir_by_val[v]["name"], abs_text(dir_by_val[v]["abs"]))
               if v in dir_by_val else "%d (illegal)" % v for v in mem["STATE"]]
        ms = ["%s %s" % (msg_by_val[v]["name"], abs_text(msg_by_val[v]["abs"]))
              if v in msg_by_val else "%d (illegal)" % v for v in mem["MSG"]]
        rel = " ".join("%s%s" % (r.upper(), row[r]) for r in ("h", "w", "x"))
        desc = ("[%d] %s: mode %s; class %s; message %s; state %s; %s." %
                (i, row["name"], ",".join(modes), ",".join(cls),
                 "any" if len(mem["MSG"]) == 16 else ", ".join(ms),
                 "any" if len(mem["STATE"]) == 8 else ", ".join(sts), rel))
        L.extend(wrap_comment(desc))
        acts = row["act"] + (" (drop not applied: no data)" if "drop" in row["act"]
                             and not p["drop"] else "")
        L.extend(wrap_comment("-> " + acts, indent="//      ", first="//   "))
        a("localparam [PE_KEY_W-1:0] PE_R%03d_KEY = %s;" %
          (i, lay.bin_fields(p["key"], lay.key, lay.key_w)))
        a("localparam [PE_KEY_W-1:0] PE_R%03d_MASK = %s;" %
          (i, lay.bin_fields(p["mask"], lay.key, lay.key_w)))
        a("localparam [PE_ACT_W-1:0] PE_R%03d_ACT = %s;" %
          (i, lay.bin_fields(p["act"], list(reversed(lay.act)), lay.act_w)))
        a("localparam [PE_RULE_IDX_W-1:0] PE_R%03d_RULE = PE_RULE_%s;" % (i, row["name"]))
    a("")
    a("// Flattened tables: row r at [r*W +: W].")
    n = len(physical)
    L.extend(flat_table("PE_ROW_KEY", "PE_KEY_W", ["PE_R%03d_KEY" % i for i in range(n)], 1))
    L.extend(flat_table("PE_ROW_MASK", "PE_KEY_W", ["PE_R%03d_MASK" % i for i in range(n)], 1))
    L.extend(flat_table("PE_ROW_ACT", "PE_ACT_W", ["PE_R%03d_ACT" % i for i in range(n)], 1))
    L.extend(flat_table("PE_ROW_RULE", "PE_RULE_IDX_W",
                        ["PE_R%03d_RULE" % i for i in range(n)], 1))
    a("")
    a("/* verilator lint_on UNUSEDPARAM */")
    for line in L:
        if len(line) > 100:
            raise RuleError("generated line over 100 columns: %s" % line)
    return "\n".join(L) + "\n"


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--check", action="store_true",
                    help="exit 1 if %s is not up to date" % os.path.basename(OUT_PATH))
    args = ap.parse_args()
    try:
        defs = parse_defs(DEFS_PATH)
        lay = Layout(defs)
        src = read_source(RULES_PATH, defs)
        logical, physical, dir_by_val, msg_by_val, mode_any = expand(src, defs, lay)
        verify(logical, physical, lay, mode_any)
        text = render(src, logical, physical, dir_by_val, msg_by_val, lay)
    except (RuleError, KeyError, OSError) as exc:
        print("gen_pe_rules: error: %s" % exc, file=sys.stderr)
        return 1
    summary = ("gen_pe_rules: %d source rows, %d table rows, key %d bits, action %d bits" %
               (len(logical), len(physical), lay.key_w, lay.act_w))
    if args.check:
        try:
            with open(OUT_PATH, encoding="ascii") as f:
                old = f.read()
        except OSError:
            old = None
        if old != text:
            print("gen_pe_rules: %s is out of date" % OUT_PATH, file=sys.stderr)
            return 1
        print(summary + "; include up to date")
        return 0
    with open(OUT_PATH, "w", encoding="ascii") as f:
        f.write(text)
    print(summary)
    return 0


if __name__ == "__main__":
    sys.exit(main())
