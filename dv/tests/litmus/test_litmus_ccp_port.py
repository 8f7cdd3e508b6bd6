"""The adapter from the runner's agent interface to the coherent client cache, against a
stand-in cache: 64-bit little-endian values at the line offset, poison is an error; a
release-consistency port makes plain loads and stores and releases and acquires at a fence
(kind RC), or, with the fenced mapping, releases after each store and acquires before each
load (kind SC)."""

import asyncio

import pytest

from dv.litmus import CcpLitmusPort
from fake_ccp_cache import FakeCcpCache


def run(coro):
    return asyncio.run(coro)


def test_mesi_store_then_load_little_endian_at_offset_0():
    cache = FakeCcpCache(port=3, rc=False)
    port = CcpLitmusPort(cache)
    run(port.store(0x1000, 0x1122334455667788))
    assert bytes(cache.lines[0x1000][:8]) == bytes.fromhex("8877665544332211")
    assert bytes(cache.lines[0x1000][8:]) == bytes(56)
    assert run(port.load(0x1000)) == 0x1122334455667788
    run(port.fence())
    assert cache.calls == [("write", 0x1000), ("read", 0x1000)]


def test_value_is_truncated_to_64_bits():
    cache = FakeCcpCache(port=0, rc=False)
    port = CcpLitmusPort(cache)
    run(port.store(0x40, (1 << 64) + 5))
    assert run(port.load(0x40)) == 5


def test_rc_plain_accesses_release_and_acquire_only_at_a_fence():
    cache = FakeCcpCache(port=1, rc=True)
    port = CcpLitmusPort(cache)
    assert port.kind == "RC"
    run(port.store(0x2000, 7))
    run(port.load(0x2000))
    run(port.fence())
    assert cache.calls == [("write", 0x2000), ("read", 0x2000), ("release", None),
                           ("acquire", None)]


def test_rc_releases_after_store_and_acquires_before_load():
    cache = FakeCcpCache(port=1, rc=True)
    port = CcpLitmusPort(cache, fenced=True)
    assert port.kind == "SC"
    run(port.store(0x2000, 7))
    run(port.load(0x2000))
    run(port.fence())
    assert cache.calls == [("write", 0x2000), ("release", None), ("acquire", None),
                           ("read", 0x2000), ("release", None), ("acquire", None)]


def test_poisoned_load_raises():
    cache = FakeCcpCache(port=2, rc=False)
    cache.poisoned.add(0x3000)
    with pytest.raises(RuntimeError, match="poisoned"):
        run(CcpLitmusPort(cache).load(0x3000))


def test_value_crossing_the_line_is_rejected():
    with pytest.raises(ValueError):
        run(CcpLitmusPort(FakeCcpCache(port=0, rc=False)).load(0x103C))
