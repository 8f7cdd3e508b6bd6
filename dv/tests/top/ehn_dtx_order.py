"""Shared parts of the tests of when direct transfer may deliver a line, and to whom: the
ATOMIC's old line after every holder's Inv-Ack (doc/protocol.rst, Rule table: "For COMP and
for ATOMIC the home collects the Inv-Acks itself and the count given is 0"; doc/units/
atomic.rst, line input), a late forwarded line of a timed-out snoop never taken as another
transaction's line (doc/units/snoop.rst, Faults; doc/units/safety.rst, Timeouts), and the
DAT link rules at an isolated port (doc/coherent_port.rst, Handshake rules and ordering
rule 9; doc/units/safety.rst, Port isolation).

Helpers: a bounded client stall of a link (ordering rule 3 allows the client a bounded stall:
the hold is released by a timer), waits on a condition with a cycle bound, the message log's
lookups these tests use, and the choice of ports by class.
"""

from dv.env.ehn_defs import D

LINE = 64


def mesi_ports(cfg):
    return [p for p in range(cfg.n_ccp) if not cfg.port_rc(p)]


def rc_ports(cfg):
    return [p for p in range(cfg.n_ccp) if cfg.port_rc(p)]


def stall_link(env, port, link, cycles):
    """Hold ready of the port's snp, hrsp or hdat link low from now for `cycles` cycles
    (released by a timer of the link engine); returns the release cycle."""
    drv = env.ccp[port].driver
    drv.hold_ready(link, True)
    until = env.engine.cycle + cycles
    env.engine.at(until, drv.hold_ready, link, False)
    return until


async def wait_for(test, cond, limit, step=5):
    """Until cond() holds, at most `limit` cycles (checked every `step`); returns cond()."""
    for _ in range(max(1, limit // step)):
        if cond():
            return True
        await test.cycles(step)
    return bool(cond())


def snoops(env, port, line, since, opcode=None):
    return env.msg_log.find(port=port, link="snp", since=since, addr=line, opcode=opcode)


def inv_ack_after(env, port, cycle):
    """The first INV_ACK the port sent at or after `cycle` (the answer to an Inv taken then:
    a client answers snoops in the order received, ordering rule 2)."""
    return env.msg_log.first(port=port, link="crsp", opcode=D.RSPC_INV_ACK, since=cycle)


def data_msgs(env, port, since, txnid=None):
    kw = {} if txnid is None else {"txnid": txnid}
    return env.msg_log.find(port=port, link="hdat", since=since, **kw)


def req_msgs(env, port, since, opcode, line):
    return [m for m in env.msg_log.find(port=port, link="req", opcode=opcode, since=since)
            if m.addr & ~(LINE - 1) == line]


def mem_writes_since(env, line, since):
    """AW handshakes of the line at or after `since` on every memory port: (cycle, port)."""
    return [(c, m.port) for m in env.mem for c, _, a in m.aw_cycles
            if a & ~(LINE - 1) == line and c >= since]
