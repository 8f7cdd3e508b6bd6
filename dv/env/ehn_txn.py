"""Transactions the coherent-port monitors publish and the scoreboard consumes.

One CcpMsg per handshake on req, snp, hrsp and crsp; one per completed line (both
beats) on hdat and cdat. Field meanings: doc/coherent_port.rst.
"""

from dataclasses import dataclass

LINKS = ("req", "snp", "hrsp", "crsp", "hdat", "cdat")


@dataclass
class CcpMsg:
    port: int             # coherent port index
    link: str             # one of LINKS
    cycle: int            # core clock cycle of the handshake (of the last beat for lines)
    opcode: int
    txnid: int = 0        # req, hrsp, hdat; cdat WR_DATA: id[5:0]
    hid: int = 0          # snp, hrsp, crsp, hdat; cdat SNP_CLEAN/SNP_DIRTY: id
    addr: int = 0         # req: byte address; snp: line-aligned byte address
    aop: int = 0          # req ATOMIC
    asize: int = 0        # req ATOMIC
    grant: int = 0        # hrsp GRANT, hdat
    ack_cnt: int = 0      # hrsp GRANT, hdat
    data: bytes = b""     # hdat, cdat: 64 bytes, beat 0 is bytes 0..31
    be: int = 0           # cdat: 64-bit byte enable of the line
    poison: bool = False  # hdat, cdat: any beat poisoned
    err: bool = False     # hdat: request failed
    crd: int = 0          # req: sent with a credit (a resend after RETRY and CREDIT)
    bad_par: bool = False  # req, crsp, cdat: a parity error the client made on purpose
    raw_id: object = None  # cdat: the whole id field of the line's beat 0 (None: not sampled)
    beat1_id: object = None  # cdat: the id field of the line's beat 1 (None: not sampled)


@dataclass
class MemMsg:
    """One memory-port burst as seen on the AXI4 master port."""
    port: int
    kind: str             # 'read' (AR with its R data) or 'write' (AW, W, B)
    cycle: int            # cycle of the address handshake
    axi_id: int
    addr: int
    data: bytes = b""     # whole burst
    strb: int = 0         # write: byte strobes of the burst
    resp: int = 0         # worst RRESP or BRESP
    poison: bool = False  # write: AWUSER[0]
