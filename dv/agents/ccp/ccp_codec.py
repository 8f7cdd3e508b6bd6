"""Coherent-port field packing and even parity (doc/coherent_port.rst, Links).

Pure functions, no simulator: the client agent's driver uses the encoders, its monitor
the decoders, and dv/tests/selftest checks one against the other. Every encoder returns
a dict from the per-port signal names of dv/tb/ehn_tb.v (g_ccp[n].<name>) to integers.

Parity is even: a parity bit is the XOR of the bits it covers, so covered bits and parity
bit hold an even number of ones. The order of the covered fields does not change an XOR,
so a parity bit is the XOR of the fields' popcounts.
"""

from dv.env.ehn_defs import D

LINE_BYTES = D.EHN_LINE_BYTES
BEAT_BYTES = D.EHN_BEAT_W // 8
BEAT_BE_MASK = (1 << D.EHN_BEAT_BE_W) - 1
LANE_MASK = (1 << D.EHN_DAT_LANE_W) - 1
LINE_BE_ALL = (1 << D.EHN_LINE_BE_W) - 1


def parity(*values):
    """Even parity bit of the concatenation of non-negative integers."""
    ones = 0
    for v in values:
        ones += int(v).bit_count()
    return ones & 1


def data_parity(beat):
    """dpar of a 256-bit beat: bit i is the parity of data[64*i+63:64*i]."""
    dpar = 0
    for lane in range(D.EHN_DAT_PAR_W):
        dpar |= parity((beat >> (D.EHN_DAT_LANE_W * lane)) & LANE_MASK) << lane
    return dpar


def line_to_beats(data):
    """64 bytes -> [beat0, beat1] integers; byte k of a beat is bits [8k+7:8k]."""
    if len(data) != LINE_BYTES:
        raise ValueError(f"a line is {LINE_BYTES} bytes, got {len(data)}")
    return [int.from_bytes(data[b * BEAT_BYTES:(b + 1) * BEAT_BYTES], "little")
            for b in range(D.EHN_BEATS)]


def beats_to_line(beats):
    """[beat0, beat1] integers -> 64 bytes."""
    return b"".join(int(b).to_bytes(BEAT_BYTES, "little") for b in beats)


def line_be_to_beats(be):
    """64-bit line byte enable -> per-beat 32-bit byte enables."""
    return [(be >> (D.EHN_BEAT_BE_W * b)) & BEAT_BE_MASK for b in range(D.EHN_BEATS)]


# ---------------------------------------------------------------------------
# Encoders: what the client drives
# ---------------------------------------------------------------------------
def enc_req(opcode, txnid, addr, aop=0, asize=0, crd=0):
    """crd: the request is sent with a credit (Retry and credit)."""
    return {
        "req_opcode": opcode, "req_txnid": txnid, "req_addr": addr,
        "req_aop": aop, "req_asize": asize, "req_crd": crd,
        "req_par": parity(opcode, txnid, addr, aop, asize, crd),
    }


def enc_crsp(opcode, hid):
    return {"crsp_opcode": opcode, "crsp_hid": hid, "crsp_par": parity(opcode, hid)}


def enc_cdat(opcode, ident, beat, data, be, poison=0):
    return {
        "cdat_opcode": opcode, "cdat_id": ident, "cdat_beat": beat, "cdat_data": data,
        "cdat_be": be, "cdat_poison": int(poison), "cdat_dpar": data_parity(data),
        "cdat_cpar": parity(opcode, ident, beat, be, int(poison)),
    }


# ---------------------------------------------------------------------------
# Parity checks of what the client receives (and of what it drove, for the monitor)
# ---------------------------------------------------------------------------
def chk_req(f):
    return parity(f["req_opcode"], f["req_txnid"], f["req_addr"], f["req_aop"],
                  f["req_asize"], f.get("req_crd", 0)) == f["req_par"]


def chk_snp(f):
    return parity(f["snp_opcode"], f["snp_hid"], f["snp_addr"]) == f["snp_par"]


def chk_hrsp(f):
    return parity(f["hrsp_opcode"], f["hrsp_txnid"], f["hrsp_hid"], f["hrsp_grant"],
                  f["hrsp_ack_cnt"]) == f["hrsp_par"]


def chk_crsp(f):
    return parity(f["crsp_opcode"], f["crsp_hid"]) == f["crsp_par"]


def chk_hdat(f):
    """(control parity ok, data parity ok) of one home-to-client beat."""
    cpar_ok = parity(f["hdat_opcode"], f["hdat_txnid"], f["hdat_hid"], f["hdat_grant"],
                     f["hdat_ack_cnt"], f["hdat_beat"], f["hdat_poison"],
                     f["hdat_err"]) == f["hdat_cpar"]
    return cpar_ok, data_parity(f["hdat_data"]) == f["hdat_dpar"]


def chk_cdat(f):
    cpar_ok = parity(f["cdat_opcode"], f["cdat_id"], f["cdat_beat"], f["cdat_be"],
                     f["cdat_poison"]) == f["cdat_cpar"]
    return cpar_ok, data_parity(f["cdat_data"]) == f["cdat_dpar"]


# Payload signal names per link (valid and ready excluded), in the wrapper's naming.
FIELDS = {
    "req": ("req_opcode", "req_txnid", "req_addr", "req_aop", "req_asize", "req_crd",
            "req_par"),
    "snp": ("snp_opcode", "snp_hid", "snp_addr", "snp_par"),
    "hrsp": ("hrsp_opcode", "hrsp_txnid", "hrsp_hid", "hrsp_grant", "hrsp_ack_cnt",
             "hrsp_par"),
    "crsp": ("crsp_opcode", "crsp_hid", "crsp_par"),
    "hdat": ("hdat_opcode", "hdat_txnid", "hdat_hid", "hdat_grant", "hdat_ack_cnt",
             "hdat_beat", "hdat_data", "hdat_poison", "hdat_err", "hdat_dpar", "hdat_cpar"),
    "cdat": ("cdat_opcode", "cdat_id", "cdat_beat", "cdat_data", "cdat_be", "cdat_poison",
             "cdat_dpar", "cdat_cpar"),
}

# Signals a wrapper may lack: req_crd came with Retry and credit. Without it a client can
# send no credited request; the agents read it as 0.
OPTIONAL = ("req_crd",)

# Bit of each link in the wrapper's ccp_fire[6*n +: 6].
FIRE_BIT = {"req": 0, "snp": 1, "hrsp": 2, "crsp": 3, "hdat": 4, "cdat": 5}
LINKS_OUT = ("req", "crsp", "cdat")     # the client drives valid
LINKS_IN = ("snp", "hrsp", "hdat")      # the client drives ready
