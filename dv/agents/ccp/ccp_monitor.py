"""Monitor of one coherent port: one CcpMsg per transfer on each of the six links.

The environment's CcpLinkEngine calls sample() at each rising edge at which a transfer
flag of this port is set (values read there are those the design sampled at that edge).
req, snp, hrsp and crsp publish one message per transfer; hdat and cdat publish one
message per line, at its last beat, with both beats' data (beat 0 is bytes 0-31).

Checks here (each a test error): even parity on every received link (snp, hrsp, hdat:
the client's check on everything it receives) and on what the client drove; on DAT, beats
of a line in order (beat 0 then beat 1) and the same opcode and IDs on both beats.

A transfer the driver corrupted on purpose (ingress-error tests; driver.sent_bad()) raises
no parity error here; its message (req, crsp, or the cdat line) has ``bad_par`` set.

Each message goes to the link's analysis port ap_<link> and to the combined port ap, and
then to the listener (the client cache). Subscribers therefore see a message before the
client cache acts on it.

Directed timing (isolation tests): ``beat_hook``, when a test sets it, is called as
beat_hook(link, beat, fields, cycle) for every hdat and cdat beat transferred, right at the
edge of its handshake (before the line's message is published), so that a test can hold a
link's ready from the next edge on (for example after beat 0 of a line).
"""

from pyuvm import uvm_analysis_port, uvm_monitor

from dv.agents.ccp import ccp_codec as codec
from dv.env.ehn_defs import D
from dv.env.ehn_txn import LINKS, CcpMsg


class CcpMonitor(uvm_monitor):
    def __init__(self, name, parent, port=0):
        super().__init__(name, parent)
        self.port = port
        self.sig = {}
        self.listener = None        # callable(CcpMsg), the client cache
        self.errors = None          # callable(str), the environment's error sink
        self.counts = {link: 0 for link in LINKS}
        self.driver = None          # the port's driver: tells deliberate parity errors
        self._bad_line = False
        self._beats = {"hdat": [], "cdat": []}
        self.beat_hook = None       # callable(link, beat, fields, cycle), set by a test

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        for link in LINKS:
            setattr(self, f"ap_{link}", uvm_analysis_port(f"ap_{link}", self))

    def bind(self, scope):
        for names in codec.FIELDS.values():
            for nm in names:
                self.sig[nm] = getattr(scope, nm, None) if nm in codec.OPTIONAL else \
                    getattr(scope, nm)

    def reset(self):
        self._beats = {"hdat": [], "cdat": []}
        self._bad_line = False

    def _err(self, text):
        msg = f"port {self.port}: {text}"
        self.logger.error(msg)
        if self.errors is not None:
            self.errors(msg)

    def _read(self, link):
        return {nm: int(self.sig[nm].value) if self.sig[nm] is not None else 0
                for nm in codec.FIELDS[link]}

    def _publish(self, msg):
        self.counts[msg.link] += 1
        self.ap.write(msg)
        getattr(self, f"ap_{msg.link}").write(msg)
        if self.listener is not None:
            self.listener(msg)

    def sample(self, cycle, fire):
        # Outgoing links first: a COMP_ACK and the DATA it answers never share an edge,
        # and the order within one edge does not matter to the home.
        if fire & 1:
            f = self._read("req")
            bad = self._deliberate("req")
            if not codec.chk_req(f) and not bad:
                self._err(f"REQ parity error (driven by the client) {f}")
            self._publish(CcpMsg(self.port, "req", cycle, f["req_opcode"],
                                 txnid=f["req_txnid"], addr=f["req_addr"],
                                 aop=f["req_aop"], asize=f["req_asize"],
                                 crd=f["req_crd"], bad_par=bad))
        if fire & 2:
            f = self._read("snp")
            if not codec.chk_snp(f):
                self._err(f"SNP parity error at cycle {cycle}: {f}")
            self._publish(CcpMsg(self.port, "snp", cycle, f["snp_opcode"],
                                 hid=f["snp_hid"], addr=f["snp_addr"]))
        if fire & 4:
            f = self._read("hrsp")
            if not codec.chk_hrsp(f):
                self._err(f"home-to-client RSP parity error at cycle {cycle}: {f}")
            self._publish(CcpMsg(self.port, "hrsp", cycle, f["hrsp_opcode"],
                                 txnid=f["hrsp_txnid"], hid=f["hrsp_hid"],
                                 grant=f["hrsp_grant"], ack_cnt=f["hrsp_ack_cnt"]))
        if fire & 8:
            f = self._read("crsp")
            bad = self._deliberate("crsp")
            if not codec.chk_crsp(f) and not bad:
                self._err(f"client-to-home RSP parity error (driven by the client) {f}")
            self._publish(CcpMsg(self.port, "crsp", cycle, f["crsp_opcode"],
                                 hid=f["crsp_hid"], bad_par=bad))
        if fire & 16:
            self._beat("hdat", cycle)
        if fire & 32:
            self._beat("cdat", cycle)

    def _deliberate(self, link):
        """The client's driver corrupted this transfer on purpose (ingress-error tests)."""
        return self.driver is not None and self.driver.sent_bad(link)

    def _beat(self, link, cycle):
        f = self._read(link)
        cpar_ok, dpar_ok = codec.chk_hdat(f) if link == "hdat" else codec.chk_cdat(f)
        if link == "cdat" and self._deliberate("cdat"):
            self._bad_line = True
            cpar_ok = dpar_ok = True
        if not cpar_ok:
            self._err(f"{link} control parity error at cycle {cycle}: "
                      f"{ {k: v for k, v in f.items() if not k.endswith('data')} }")
        if not dpar_ok:
            self._err(f"{link} data parity error at cycle {cycle}")
        beats = self._beats[link]
        beat = f[f"{link}_beat"]
        if self.beat_hook is not None:
            self.beat_hook(link, beat, f, cycle)
        if beat != len(beats):
            self._err(f"{link} beat {beat} out of order at cycle {cycle} "
                      f"(expected beat {len(beats)})")
            beats.clear()
            if beat != 0:
                return
        if beats and not (link == "cdat" and self._bad_line):
            # (a line corrupted on purpose may differ between its beats: the home's checks
            # are what it tests)
            first = beats[0]
            keys = ([f"{link}_opcode", f"{link}_txnid", f"{link}_hid", f"{link}_grant",
                     f"{link}_ack_cnt", f"{link}_err"] if link == "hdat"
                    else [f"{link}_opcode", f"{link}_id"])
            for k in keys:
                if first[k] != f[k]:
                    self._err(f"{link} {k} differs between the beats of a line at "
                              f"cycle {cycle}: {first[k]} then {f[k]}")
        beats.append(f)
        if len(beats) < D.EHN_BEATS:
            return
        data = codec.beats_to_line([b[f"{link}_data"] for b in beats])
        poison = any(b[f"{link}_poison"] for b in beats)
        first = beats[0]
        if link == "hdat":
            msg = CcpMsg(self.port, "hdat", cycle, first["hdat_opcode"],
                         txnid=first["hdat_txnid"], hid=first["hdat_hid"],
                         grant=first["hdat_grant"], ack_cnt=first["hdat_ack_cnt"],
                         data=data, poison=poison,
                         err=any(b["hdat_err"] for b in beats))
        else:
            ident = first["cdat_id"]
            be = 0
            for b, bf in enumerate(beats):
                be |= bf["cdat_be"] << (D.EHN_BEAT_BE_W * b)
            wr = first["cdat_opcode"] == D.DATC_WR_DATA
            msg = CcpMsg(self.port, "cdat", cycle, first["cdat_opcode"],
                         txnid=(ident & ((1 << D.CCP_TXN_W) - 1)) if wr else 0,
                         hid=0 if wr else ident, data=data, be=be, poison=poison,
                         bad_par=self._bad_line, raw_id=ident,
                         beat1_id=beats[-1]["cdat_id"])
            self._bad_line = False
        beats.clear()
        self._publish(msg)
