"""Raw requests with a deliberate fault on chosen coherent ports, and their answers.

A txnid (RAW_TXNID) is taken out of each port's client cache's pool; the port's monitor
listener keeps every home-to-client RSP or DAT message of that txnid (other than RETRY and
CREDIT) for the test instead of the cache, which never asked for it. send() queues a REQ the
cache does not know of (a GetS, optionally with one field flipped: the driver keeps the
original parity, so the home sees a parity error, doc/units/ingress.rst, Parity and illegal
messages) on several ports from the same Python step, so that with no other traffic their
REQs are presented in the same cycle. answers() are the messages kept for a port.
"""

from dv.env.ehn_defs import D

RAW_TXNID = (1 << D.CCP_TXN_W) - 1


class RawReqs:
    def __init__(self, test, ports):
        self.test = test
        self.env = test.env
        self.ports = list(ports)
        self.kept = {p: [] for p in self.ports}
        self.install()

    def install(self):
        """(Again after a client's reset, which refills its txnid pool.)"""
        for p in self.ports:
            agent = self.env.ccp[p]
            cache = agent.cache
            cache.free_ids = type(cache.free_ids)(t for t in cache.free_ids if t != RAW_TXNID)
            agent.monitor.listener = self._listener(p, cache.on_msg)

    def _listener(self, port, forward):
        def take(msg):
            if msg.link in ("hrsp", "hdat") and msg.txnid == RAW_TXNID and not (
                    msg.link == "hrsp" and msg.opcode in (D.RSPH_CREDIT, D.RSPH_RETRY)):
                self.kept[port].append(msg)
                return
            forward(msg)
        return take

    def send(self, lines, flip="req_par"):
        """{port: line}: one raw GetS per port, all queued now."""
        for p, line in lines.items():
            self.env.ccp[p].driver.send_raw_req(D.REQ_GETS, RAW_TXNID, line, flip=flip)

    async def handshakes(self, since, ports, cycles=400):
        """{port: cycle of its REQ handshake with bad parity since `since`} (missing ports
        were not taken within `cycles`)."""
        got = {}
        for _ in range(cycles // 5):
            for p in ports:
                if p not in got:
                    m = self.env.msg_log.first(port=p, link="req", since=since, bad_par=True)
                    if m is not None:
                        got[p] = m.cycle
            if len(got) == len(ports):
                break
            await self.test.cycles(5)
        return got

    async def answers(self, port, cycles=3000):
        """The messages kept for a port's raw txnid once one has come (waits up to `cycles`,
        then 20 cycles more for a second)."""
        for _ in range(cycles // 10):
            if self.kept[port]:
                break
            await self.test.cycles(10)
        await self.test.cycles(20)
        return list(self.kept[port])

    def one_err(self, port):
        """None when the port's raw REQ had exactly one answer and it was RSPH_ERR."""
        got = self.kept[port]
        if len(got) == 1 and got[0].link == "hrsp" and got[0].opcode == D.RSPH_ERR:
            return None
        return (f"port {port}: raw REQ answered {[(m.link, m.opcode) for m in got]}, expected "
                f"one RSPH_ERR")
