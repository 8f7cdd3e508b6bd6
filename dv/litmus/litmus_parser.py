"""Parser of herd litmus files in the X86 dialect.

Accepted, in this order (blank lines anywhere; herd comments "(* ... *)" anywhere):

- the header "X86 <name>";
- an optional description on one line in double quotes;
- optional herd "Key=Value" lines (Cycle=, Relax=, ...), kept in LitmusTest.info;
- the initial state "{ ... }" on one or more lines: items "x=0", "[x]=0" and "0:EAX=0"
  separated by ";"; a location or register not given is 0;
- the thread table: the row "P0 | P1 | ... ;" and instruction rows of the same number of
  "|"-separated cells ending in ";" (a cell may be empty). Instructions: MOV [x],$imm,
  MOV [x],REG, MOV REG,[x], MOV REG,$imm and MFENCE; registers EAX, EBX, ECX, EDX, ESI, EDI;
- an optional "locations [k; ...]" clause naming further keys to observe;
- the final condition: "exists", "~exists" or "forall", then a proposition of atoms
  "T:REG=v", "x=v" or "[x]=v" combined with "/\\", "\\/", "not" or "~", parentheses,
  "true" and "false". Values are non-negative decimal or 0x-prefixed hexadecimal integers.

Anything else (another architecture, other instructions, indirect addressing, labels,
"filter", typed initial values, negative values) raises LitmusSyntaxError naming the line.
"""

import re
from pathlib import Path

from dv.litmus.litmus_instr import FENCE, LOAD, MOVI, STORE, LitmusInstr
from dv.litmus.litmus_syntax_error import LitmusSyntaxError
from dv.litmus.litmus_test_def import QUANTIFIERS, LitmusTest, reg_key

ARCH = "X86"
REGISTERS = ("EAX", "EBX", "ECX", "EDX", "ESI", "EDI")
VALUE_MAX = (1 << 64) - 1
_IDENT = r"[A-Za-z_][A-Za-z0-9_]*"
_VALUE = r"-?(?:0[xX][0-9a-fA-F]+|[0-9]+)"
_RE_HEADER = re.compile(r"^(\S+)\s+(\S+)$")
_RE_INFO = re.compile(r"^([A-Z][A-Za-z0-9_-]*)\s*=(.*)$")
_RE_INIT_REG = re.compile(rf"^([0-9]+)\s*:\s*({_IDENT})\s*=\s*(\S+)$")
_RE_INIT_LOC = re.compile(rf"^(\[\s*)?({_IDENT})(\s*\])?\s*=\s*(\S+)$")
_RE_THREAD = re.compile(r"^P([0-9]+)$")
_RE_MEM = re.compile(rf"^\[\s*({_IDENT})\s*\]$")
_RE_IMM = re.compile(rf"^\$\s*({_VALUE})$")
_RE_TOKEN = re.compile(
    r"\s*(?:(?P<and>/\\)|(?P<or>\\/)|(?P<lp>\()|(?P<rp>\))|(?P<lb>\[)|(?P<rb>\])"
    rf"|(?P<eq>=)|(?P<tilde>~)|(?P<semi>;)|(?P<reg>[0-9]+:{_IDENT})|(?P<num>{_VALUE})"
    rf"|(?P<ident>{_IDENT}))")
_KEYWORDS = ("exists", "forall", "locations", "filter")


def parse_litmus(text, source="<string>"):
    """Parse the text of a litmus file; returns a LitmusTest."""
    return LitmusParser(text, source).parse()


def load_litmus(path):
    """Read and parse a litmus file."""
    path = Path(path)
    return parse_litmus(path.read_text(), source=path.name)


class LitmusParser:
    def __init__(self, text, source):
        self.source = source
        self.lines = _strip_comments(text, source).split("\n")
        self.raw = text.split("\n")
        self.pos = 0                  # index of the next line to read
        self.init_lines = {}          # key -> line of its initial value
        self.last_line = max([n + 1 for n, t in enumerate(self.lines) if t.strip()] or [1])

    # -- helpers ------------------------------------------------------------------------
    def _err(self, line, message):
        text = self.raw[line - 1].strip() if 0 < line <= len(self.raw) else None
        raise LitmusSyntaxError(self.source, line, message, text)

    def _next_line(self, what):
        """The next non-blank line as (number, stripped text); error at the end of file."""
        while self.pos < len(self.lines):
            self.pos += 1
            text = self.lines[self.pos - 1].strip()
            if text:
                return self.pos, text
        self._err(self.last_line, f"end of file where {what} was expected")

    def _peek_line(self):
        idx = self.pos
        while idx < len(self.lines):
            text = self.lines[idx].strip()
            if text:
                return idx + 1, text
            idx += 1
        return None, None

    def _value(self, text, line):
        if not re.fullmatch(_VALUE, text):
            self._err(line, f"'{text}' is not an integer value")
        digits = text.lstrip("-")
        value = int(digits[2:], 16) if digits[:2] in ("0x", "0X") else int(digits, 10)
        value = -value if text.startswith("-") else value
        if value < 0:
            self._err(line, f"negative value {text} is not supported")
        if value > VALUE_MAX:
            self._err(line, f"value {text} does not fit in 64 bits")
        return value

    # -- sections -------------------------------------------------------------------------
    def parse(self):
        line, text = self._next_line("the header 'X86 <name>'")
        m = _RE_HEADER.match(text)
        if not m:
            self._err(line, "the header must be '<architecture> <name>'")
        if m.group(1) != ARCH:
            self._err(line, f"architecture '{m.group(1)}' is not supported (only {ARCH})")
        test = LitmusTest(arch=ARCH, name=m.group(2), source=self.source)
        self._parse_preamble(test)
        self._parse_init(test)
        self._parse_threads(test)
        self._parse_final(test)
        return test

    def _parse_preamble(self, test):
        line, text = self._peek_line()
        if text is not None and text.startswith('"'):
            self._next_line("the description")
            if len(text) < 2 or not text.endswith('"') or '"' in text[1:-1]:
                self._err(line, "the description must be one line in double quotes")
            test.doc = text[1:-1].strip()
        while True:
            line, text = self._peek_line()
            if text is None or text.startswith("{"):
                return
            m = _RE_INFO.match(text)
            if not m:
                self._err(line, "expected the initial state '{ ... }'")
            self._next_line("a Key=Value line")
            test.info[m.group(1)] = m.group(2).strip()

    def _parse_init(self, test):
        line, text = self._next_line("the initial state '{ ... }'")
        if not text.startswith("{"):
            self._err(line, "expected the initial state '{ ... }'")
        body = []                     # (line, text) pieces inside the braces
        text = text[1:]
        while True:
            if "}" in text:
                inner, rest = text.split("}", 1)
                body.append((line, inner))
                if rest.strip():
                    self._err(line, f"unexpected text '{rest.strip()}' after '}}'")
                break
            body.append((line, text))
            line, text = self._next_line("'}' closing the initial state")
        for line, piece in body:
            for item in piece.split(";"):
                item = item.strip()
                if item:
                    self._init_item(test, line, item)

    def _init_item(self, test, line, item):
        m = _RE_INIT_REG.match(item)
        if m:
            reg = m.group(2).upper()
            if reg not in REGISTERS:
                self._err(line, f"'{m.group(2)}' is not a register ({', '.join(REGISTERS)})")
            key = reg_key(int(m.group(1)), reg)
            value = m.group(3)
        else:
            m = _RE_INIT_LOC.match(item)
            if not m or bool(m.group(1)) != bool(m.group(3)):
                self._err(line, f"unsupported initial-state item '{item}'")
            key = m.group(2)
            if key.upper() in REGISTERS:
                self._err(line, f"'{key}' is a register name, not a memory location")
            value = m.group(4)
        if key in test.init:
            self._err(line, f"'{key}' is given an initial value twice")
        test.init[key] = self._value(value, line)
        self.init_lines[key] = line

    def _parse_threads(self, test):
        line, text = self._next_line("the thread row 'P0 | P1 ... ;'")
        head_line = line
        cells = self._row_cells(line, text)
        for tid, cell in enumerate(cells):
            m = _RE_THREAD.match(cell)
            if not m or int(m.group(1)) != tid:
                self._err(line, f"thread column {tid} must be named P{tid}, found '{cell}'")
        test.threads = [[] for _ in cells]
        while True:
            line, text = self._peek_line()
            if text is None:
                self._err(self.last_line, "end of file where the final condition was "
                          "expected")
            word = re.match(r"~?\s*([A-Za-z_]*)", text).group(1)
            if text.startswith("~") or word in _KEYWORDS:
                break
            self._next_line("an instruction row")
            row = self._row_cells(line, text)
            if len(row) != len(cells):
                self._err(line, f"the row has {len(row)} cells, the table has "
                          f"{len(cells)} threads")
            for tid, cell in enumerate(row):
                if cell:
                    test.threads[tid].append(self._instr(line, cell))
        for tid in range(len(cells)):
            if not test.threads[tid]:
                self._err(head_line, f"thread P{tid} has no instructions")
        for key in test.init:
            if ":" in key and int(key.split(":")[0]) >= len(cells):
                self._err(self.init_lines[key], f"the initial state names '{key}', but "
                          f"there are only {len(cells)} threads")

    def _row_cells(self, line, text):
        if not text.endswith(";"):
            self._err(line, "a thread-table row must end with ';'")
        return [cell.strip() for cell in text[:-1].split("|")]

    def _instr(self, line, cell):
        words = cell.split(None, 1)
        mnem = words[0].upper()
        if mnem == "MFENCE":
            if len(words) > 1:
                self._err(line, f"MFENCE takes no operands: '{cell}'")
            return LitmusInstr(FENCE, line=line, text="MFENCE")
        if mnem != "MOV":
            self._err(line, f"unsupported instruction '{cell}' (supported: MOV, MFENCE)")
        ops = words[1].split(",") if len(words) > 1 else []
        if len(ops) != 2:
            self._err(line, f"MOV takes two operands: '{cell}'")
        dst, src = ops[0].strip(), ops[1].strip()
        text = f"MOV {dst},{src}"
        mem_dst, mem_src = _RE_MEM.match(dst), _RE_MEM.match(src)
        imm = _RE_IMM.match(src)
        for m in (mem_dst, mem_src):
            if m and m.group(1).upper() in REGISTERS:
                self._err(line, f"indirect addressing through a register is not supported: "
                          f"'{cell}'")
        if mem_dst and imm:
            value = self._value(imm.group(1), line)
            return LitmusInstr(STORE, loc=mem_dst.group(1), value=value, line=line, text=text)
        if mem_dst and src.upper() in REGISTERS:
            return LitmusInstr(STORE, loc=mem_dst.group(1), src=src.upper(), line=line,
                               text=text)
        if dst.upper() in REGISTERS and mem_src:
            return LitmusInstr(LOAD, loc=mem_src.group(1), reg=dst.upper(), line=line,
                               text=text)
        if dst.upper() in REGISTERS and imm:
            return LitmusInstr(MOVI, reg=dst.upper(), value=self._value(imm.group(1), line),
                               line=line, text=text)
        self._err(line, f"unsupported MOV operands '{dst}' and '{src}' (supported: "
                  f"[x],$imm; [x],REG; REG,[x]; REG,$imm)")

    # -- final part: locations clause and condition ------------------------------------------
    def _tokens(self):
        """Tokens of the rest of the file as (kind, text, line)."""
        toks = []
        for idx in range(self.pos, len(self.lines)):
            text = self.lines[idx]
            col = 0
            while col < len(text):
                if text[col:].strip() == "":
                    break
                m = _RE_TOKEN.match(text, col)
                if not m or m.end() == col:
                    self._err(idx + 1, f"unexpected text '{text[col:].strip()}'")
                toks.append((m.lastgroup, m.group(m.lastgroup), idx + 1))
                col = m.end()
        self.pos = len(self.lines)
        return toks

    def _parse_final(self, test):
        self.toks = self._tokens()
        self.tix = 0
        self.test = test
        locs = set(test.init) - {k for k in test.init if ":" in k}
        for thread in test.threads:
            locs |= {ins.loc for ins in thread if ins.loc is not None}
        test.locations = tuple(sorted(locs))
        kind, text, line = self._tok("a final condition")
        if kind == "ident" and text == "locations":
            test.extra_keys = tuple(self._locations_clause())
            kind, text, line = self._tok("a final condition")
        if kind == "ident" and text == "filter":
            self._err(line, "the 'filter' clause is not supported")
        if kind == "tilde":
            kind, text, line = self._tok("'exists' after '~'")
            text = "~" + text
        if kind != "ident" or text not in QUANTIFIERS:
            self._err(line, f"expected exists, ~exists or forall, found '{text}'")
        test.quantifier = text
        test.cond = self._expr()
        if self.tix < len(self.toks):
            _, text, line = self.toks[self.tix]
            self._err(line, f"unexpected '{text}' after the final condition")

    def _tok(self, what):
        if self.tix >= len(self.toks):
            last = self.toks[-1][2] if self.toks else self.last_line
            self._err(last, f"end of file where {what} was expected")
        tok = self.toks[self.tix]
        self.tix += 1
        return tok

    def _peek(self):
        return self.toks[self.tix] if self.tix < len(self.toks) else (None, None, None)

    def _locations_clause(self):
        kind, text, line = self._tok("'['")
        if kind != "lb":
            self._err(line, "expected '[' after 'locations'")
        keys = []
        while True:
            kind, text, line = self._tok("']'")
            if kind == "rb":
                return keys
            if kind == "semi":
                continue
            keys.append(self._key(kind, text, line))

    def _key(self, kind, text, line):
        """A register 'T:REG' or a location name; checks it against the test."""
        if kind == "reg":
            tid, reg = text.split(":")
            if int(tid) >= len(self.test.threads):
                self._err(line, f"'{text}' names thread {tid}, but there are only "
                          f"{len(self.test.threads)} threads")
            if reg.upper() not in REGISTERS:
                self._err(line, f"'{reg}' is not a register ({', '.join(REGISTERS)})")
            return reg_key(int(tid), reg.upper())
        if kind == "ident" and text.upper() not in REGISTERS and text not in (
                "not", "true", "false") + _KEYWORDS:
            if text not in self.test.locations:
                self._err(line, f"location '{text}' is not used by any thread or the "
                          f"initial state")
            return text
        self._err(line, f"expected a register 'T:REG' or a location, found '{text}'")

    def _expr(self):
        terms = [self._term()]
        while self._peek()[0] == "or":
            self.tix += 1
            terms.append(self._term())
        return terms[0] if len(terms) == 1 else ("or", terms)

    def _term(self):
        factors = [self._factor()]
        while self._peek()[0] == "and":
            self.tix += 1
            factors.append(self._factor())
        return factors[0] if len(factors) == 1 else ("and", factors)

    def _factor(self):
        kind, text, line = self._tok("a proposition")
        if kind == "tilde" or (kind == "ident" and text == "not"):
            return ("not", self._factor())
        if kind == "lp":
            expr = self._expr()
            kind, text, line = self._tok("')'")
            if kind != "rp":
                self._err(line, f"expected ')', found '{text}'")
            return expr
        if kind == "ident" and text in ("true", "false"):
            return (text,)
        if kind == "lb":
            kind, text, line = self._tok("a location")
            if kind != "ident":
                self._err(line, f"expected a location after '[', found '{text}'")
            key = self._key(kind, text, line)
            kind, text, line = self._tok("']'")
            if kind != "rb":
                self._err(line, f"expected ']', found '{text}'")
        else:
            key = self._key(kind, text, line)
        kind, text, line = self._tok("'='")
        if kind != "eq":
            self._err(line, f"expected '=' after '{key}', found '{text}'")
        kind, text, line = self._tok("a value")
        if kind != "num":
            self._err(line, f"expected an integer value, found '{text}'")
        return ("eq", key, self._value(text, line))


def _strip_comments(text, source):
    """Blank out herd comments "(* ... *)" (nested), keeping newlines and quoted strings."""
    out = []
    depth = 0
    quoted = False
    start_line = 0
    line = 1
    i = 0
    while i < len(text):
        ch = text[i]
        if ch == "\n":
            line += 1
            quoted = False
            out.append(ch)
            i += 1
            continue
        if depth == 0 and ch == '"':
            quoted = not quoted
        if not quoted and text.startswith("(*", i):
            if depth == 0:
                start_line = line
            depth += 1
            out.append("  ")
            i += 2
            continue
        if depth and text.startswith("*)", i):
            depth -= 1
            out.append("  ")
            i += 2
            continue
        out.append(" " if depth else ch)
        i += 1
    if depth:
        lines = text.split("\n")
        raise LitmusSyntaxError(source, start_line, "unterminated comment '(*'",
                                lines[start_line - 1].strip())
    return "".join(out)
