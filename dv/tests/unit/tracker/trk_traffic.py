"""Random request source for the tracker's unit tests.

Requests come from the coherent ports in random order to a pool of lines; the pool has pairs
of lines that differ in one address bit only (so that every bit of the CAM compare matters).
The opcode follows the requesting port's role for the line in the engine stand-in's directory
at the time the request is made (owner: mostly PutM, PutE, PutO; holder: PutS, GetM, GetS;
neither: GetS, GetM, GetV, PutV, ATOMIC), with a few stale Puts and illegal requests; by the
time a request is looked up the directory may have moved on, which gives stale Puts and illegal
requests as in a real system. The last port is release-consistency class and sends GetV, PutV
and ATOMIC only. Each port's txnids and two write-data slots are respected.
"""

from dv.env.ehn_defs import D

ROLE_OPS = {
    "owner": ((D.REQ_PUTM, 5), (D.REQ_PUTE, 2), (D.REQ_PUTO, 2), (D.REQ_GETM, 0.1),
              (D.REQ_GETS, 0.1)),
    "sharer": ((D.REQ_PUTS, 3), (D.REQ_GETM, 3), (D.REQ_GETS, 1), (D.REQ_GETV, 1),
               (D.REQ_PUTV, 0.5), (D.REQ_ATOMIC, 0.5), (D.REQ_PUTE, 0.2)),
    "none": ((D.REQ_GETS, 4), (D.REQ_GETM, 3), (D.REQ_GETV, 1), (D.REQ_PUTV, 1),
             (D.REQ_ATOMIC, 1), (D.REQ_PUTM, 0.3), (D.REQ_PUTS, 0.3), (D.REQ_PUTE, 0.2)),
    "rc": ((D.REQ_GETV, 3), (D.REQ_PUTV, 2), (D.REQ_ATOMIC, 1)),
}


def line_pool(rng, n, line_w):
    lines = []
    while len(lines) < n:
        ln = rng.getrandbits(line_w)
        lines.append(ln)
        if len(lines) < n:
            lines.append(ln ^ (1 << rng.randrange(line_w)))
    return list(dict.fromkeys(lines))[:n]


class RandomTraffic:
    def __init__(self, env, n_req, n_lines, p_valid=0.9, p_illegal=0.004):
        self.env = env
        self.rng = env.rng
        self.n_req = n_req
        self.sent = 0
        self.lines = line_pool(self.rng, n_lines, env.line_w)
        self.p_valid = p_valid
        self.p_illegal = p_illegal

    def done(self):
        return self.sent >= self.n_req

    def _pick(self, table):
        total = sum(w for _, w in table)
        x = self.rng.random() * total
        for op, w in table:
            x -= w
            if x < 0:
                return op
        return table[-1][0]

    def __call__(self, t):
        if self.sent >= self.n_req or self.rng.random() > self.p_valid:
            return None
        env = self.env
        port = self.rng.randrange(env.n_ccp)
        line = self.rng.choice(self.lines)
        if env.port_class(port) == D.CLASS_RC:
            role = "rc"
        else:
            role = env.pe.role(port, line)
        opc = self._pick(ROLE_OPS[role])
        if self.rng.random() < self.p_illegal:
            opc = self.rng.randrange(D.REQ_ATOMIC + 1, 16)
        req = env.new_req(port, opc, line)
        if req is None and opc in (D.REQ_PUTM, D.REQ_PUTO, D.REQ_PUTV, D.REQ_ATOMIC):
            req = env.new_req(port, D.REQ_GETV if role == "rc" else D.REQ_GETS, line)
        if req is not None:
            self.sent += 1
        return req
