"""Self-tests of the reference model and scoreboard on hand-made traces."""

import heapq
import random

import pytest

from rl_model import atomic_result, lanes_of
from rl_scoreboard import Scoreboard
from rl_types import BEAT_BYTES, LINE_BYTES, SECTOR_BYTES, Aop, Op, Request, RspBeat, Scope, Sem

LINE = 0x4000
BYTE = LINE + 5


# Request builders

def load(warp, tag, addr=LINE, sectors=0x1, scope=Scope.WG, sem=Sem.RELAXED):
    return Request(warp=warp, tag=tag, op=Op.LOAD, scope=scope, sem=sem, addr=addr, sectors=sectors)


def store(warp, tag, values, addr=LINE, scope=Scope.WG, sem=Sem.RELAXED, sectors=None):
    """Store of {line offset: byte}."""
    data = bytearray(LINE_BYTES)
    be = 0
    for offset, value in values.items():
        data[offset] = value
        be |= 1 << offset
    if sectors is None:
        sectors = 0
        for sector in range(4):
            if be >> (SECTOR_BYTES * sector) & ((1 << SECTOR_BYTES) - 1):
                sectors |= 1 << sector
    return Request(warp=warp, tag=tag, op=Op.STORE, scope=scope, sem=sem, addr=addr, sectors=sectors,
                   be=be, data=bytes(data))


def atomic(warp, tag, offset, aop, operand, asize=0, compare=0, addr=LINE, scope=Scope.DEVICE,
           sem=Sem.RELAXED):
    size = 8 if asize else 4
    data = bytearray(LINE_BYTES)
    data[offset:offset + size] = operand.to_bytes(size, "little")
    other = offset ^ SECTOR_BYTES
    data[other:other + size] = compare.to_bytes(size, "little")
    return Request(warp=warp, tag=tag, op=Op.ATOMIC, aop=aop, asize=asize, scope=scope, sem=sem, addr=addr,
                   sectors=1 << (offset // SECTOR_BYTES), be=((1 << size) - 1) << offset, data=bytes(data))


def fence(warp, tag, sem=Sem.RELEASE, scope=Scope.DEVICE):
    return Request(warp=warp, tag=tag, op=Op.FENCE, scope=scope, sem=sem)


class Trace:
    """Drives a scoreboard with port events by hand."""

    def __init__(self, memory=None, **options):
        self.memory = dict(memory or {})
        options.setdefault("scope_built", True)
        options.setdefault("atomics_built", True)
        self.sb = Scoreboard(self.read, **options)

    def read(self, addr):
        return self.memory.get(addr, 0)

    def accept(self, cycle, cu, req):
        self.sb.on_accept(cu, cycle, req)

    def beat(self, cycle, cu, req, half=0, last=1, err=0, data=bytes(BEAT_BYTES)):
        self.sb.on_beat(cu, cycle, RspBeat(warp=req.warp, tag=req.tag, half=half, err=err, last=last,
                                           data=data))

    def load_rsp(self, cycle, cu, req, values=None, fill=0):
        """Answer a load with the memory image, changed by {line offset: byte}."""
        line = bytearray(self.read(req.line() + offset) for offset in range(LINE_BYTES))
        for offset, value in (values or {}).items():
            line[offset] = value
        halves = req.halves()
        for index, half in enumerate(halves):
            self.beat(cycle + index, cu, req, half=half, last=int(index == len(halves) - 1),
                      data=bytes(line[half * BEAT_BYTES:(half + 1) * BEAT_BYTES]))

    def host_write(self, cycle, values):
        """The host writes {line offset: byte} of LINE in its memory."""
        for offset, value in values.items():
            self.sb.on_host_write(cycle, LINE + offset, bytes([value]))
            self.memory[LINE + offset] = value

    def host_read(self, cycle, values):
        """The host reads {line offset: byte} of LINE from its memory."""
        for offset, value in values.items():
            self.sb.check_host_read(cycle, LINE + offset, bytes([value]))

    def atomic_rsp(self, cycle, cu, req, old):
        offset = (req.be & -req.be).bit_length() - 1
        size = 8 if req.asize else 4
        data = bytearray(BEAT_BYTES)
        data[offset % BEAT_BYTES:offset % BEAT_BYTES + size] = old.to_bytes(size, "little")
        self.beat(cycle, cu, req, half=offset // BEAT_BYTES, data=bytes(data))


def word_memory(offset, value, size=4):
    return {LINE + offset + index: value >> (8 * index) & 0xFF for index in range(size)}


# Stale reads

def test_stale_workgroup_read_of_other_cu_store_allowed():
    trace = Trace()
    st = store(1, 1, {5: 0xAA})
    trace.accept(10, 0, st)
    trace.beat(15, 0, st)
    ld = load(2, 1)
    trace.accept(20, 1, ld)
    trace.load_rsp(25, 1, ld, {5: 0x00})
    trace.sb.final_check()


def test_stale_bypass_read_of_other_cu_store_rejected():
    trace = Trace()
    st = store(1, 1, {5: 0xAA})
    trace.accept(10, 0, st)
    trace.beat(15, 0, st)
    ld = load(2, 1, scope=Scope.DEVICE)
    trace.accept(20, 1, ld)
    with pytest.raises(AssertionError, match="byte 0x4005 read 0x00"):
        trace.load_rsp(25, 1, ld, {5: 0x00})


def test_stale_workgroup_read_after_refresh_rejected():
    trace = Trace()
    st = store(1, 1, {5: 0xAA})
    trace.accept(10, 0, st)
    trace.beat(15, 0, st)
    bypass = load(3, 1, scope=Scope.DEVICE)
    trace.accept(18, 1, bypass)
    ld = load(2, 1)
    trace.accept(20, 1, ld)
    trace.load_rsp(22, 1, bypass, {5: 0xAA})
    with pytest.raises(AssertionError, match="allowed {0xaa}"):
        trace.load_rsp(25, 1, ld, {5: 0x00})


def test_workgroup_read_after_device_acquire_refreshes():
    trace = Trace()
    st = store(1, 1, {5: 0xAA})
    trace.accept(10, 0, st)
    trace.beat(15, 0, st)
    acquire = load(4, 1, addr=LINE + 0x800, scope=Scope.DEVICE, sem=Sem.ACQUIRE)
    trace.accept(16, 1, acquire)
    trace.load_rsp(19, 1, acquire)
    stale = load(2, 1)
    trace.accept(19, 1, stale)
    ld = load(2, 2)
    trace.accept(20, 1, ld)
    trace.load_rsp(24, 1, stale, {5: 0x00})
    with pytest.raises(AssertionError, match="byte 0x4005"):
        trace.load_rsp(25, 1, ld, {5: 0x00})


# Own stores

def test_own_store_seen_by_later_load():
    trace = Trace()
    st = store(1, 1, {5: 0xAA})
    trace.accept(10, 0, st)
    ld = load(2, 1)
    trace.accept(12, 0, ld)
    trace.load_rsp(20, 0, ld, {5: 0xAA})
    trace.beat(30, 0, st)
    trace.sb.final_check()


def test_stale_read_after_own_store_rejected():
    trace = Trace()
    st = store(1, 1, {5: 0xAA})
    trace.accept(10, 0, st)
    ld = load(2, 1)
    trace.accept(12, 0, ld)
    with pytest.raises(AssertionError, match="cu 0 warp 2 tag 1 load: byte 0x4005 read 0x00"):
        trace.load_rsp(20, 0, ld, {5: 0x00})


def test_parked_store_release_passed_by_other_warp():
    """Another warp of the CU can pass a store-release the tile still holds."""
    trace = Trace()
    st = store(1, 1, {5: 0xAA}, scope=Scope.DEVICE, sem=Sem.RELEASE)
    trace.accept(10, 0, st)
    ld = load(2, 1)
    trace.accept(12, 0, ld)
    trace.load_rsp(20, 0, ld, {5: 0x00})
    trace.beat(30, 0, st)
    trace.sb.final_check()


def test_parked_store_release_seen_by_own_warp():
    """The warp's own younger load waits behind its parked store-release."""
    trace = Trace()
    st = store(1, 1, {5: 0xAA}, scope=Scope.DEVICE, sem=Sem.RELEASE)
    trace.accept(10, 0, st)
    ld = load(1, 2)
    trace.accept(12, 0, ld)
    with pytest.raises(AssertionError, match="cu 0 warp 1 tag 2 load: byte 0x4005 read 0x00"):
        trace.load_rsp(20, 0, ld, {5: 0x00})


def test_store_passing_parked_release_may_be_overwritten():
    """A store of another warp that passed a parked store-release can be performed
    before it, so a later reader may see the release's value."""
    trace = Trace()
    rel = store(1, 1, {5: 0x73}, scope=Scope.DEVICE, sem=Sem.RELEASE)
    trace.accept(10, 0, rel)
    st = store(2, 1, {5: 0xAC})
    trace.accept(12, 0, st)
    trace.beat(20, 0, st)
    trace.beat(30, 0, rel)
    ld = load(3, 1, scope=Scope.DEVICE)
    trace.accept(40, 0, ld)
    trace.load_rsp(50, 0, ld, {5: 0x73})
    trace.sb.final_check()


def test_load_then_store_of_same_cu():
    trace = Trace()
    ld = load(2, 1)
    trace.accept(10, 0, ld)
    st = store(1, 1, {5: 0xAA})
    trace.accept(11, 0, st)
    trace.beat(14, 0, st)
    trace.load_rsp(20, 0, ld, {5: 0x00})
    trace.sb.final_check()

    trace = Trace()
    ld = load(2, 1)
    trace.accept(10, 0, ld)
    st = store(1, 1, {5: 0xAA})
    trace.accept(11, 0, st)
    trace.beat(14, 0, st)
    with pytest.raises(AssertionError, match="allowed {0x00}"):
        trace.load_rsp(20, 0, ld, {5: 0xAA})


def test_load_may_see_concurrent_store_of_other_cu():
    trace = Trace()
    ld = load(2, 1, scope=Scope.DEVICE)
    trace.accept(10, 0, ld)
    st = store(1, 1, {5: 0xAA})
    trace.accept(11, 1, st)
    trace.load_rsp(20, 0, ld, {5: 0xAA})
    trace.beat(25, 1, st)
    trace.sb.final_check()


# Two writers

def test_concurrent_stores_of_two_cus():
    trace = Trace()
    first = store(1, 1, {5: 0x11})
    second = store(1, 1, {5: 0x22})
    trace.accept(10, 0, first)
    trace.accept(11, 1, second)
    trace.beat(30, 0, first)
    trace.beat(31, 1, second)
    for cu, value in ((2, 0x11), (3, 0x22)):
        ld = load(5, 7, scope=Scope.DEVICE)
        trace.accept(40, cu, ld)
        trace.load_rsp(45, cu, ld, {5: value})
    for value in (0x00, 0x33):
        ld = load(6, value, scope=Scope.DEVICE)
        trace.accept(50, 2, ld)
        with pytest.raises(AssertionError, match=r"allowed {0x11, 0x22}"):
            trace.load_rsp(55, 2, ld, {5: value})


def test_ordered_stores_of_two_cus():
    trace = Trace()
    first = store(1, 1, {5: 0x11})
    trace.accept(10, 0, first)
    trace.beat(20, 0, first)
    second = store(1, 1, {5: 0x22})
    trace.accept(21, 1, second)
    trace.beat(30, 1, second)
    ld = load(5, 7, scope=Scope.DEVICE)
    trace.accept(40, 2, ld)
    with pytest.raises(AssertionError, match=r"allowed {0x22}"):
        trace.load_rsp(45, 2, ld, {5: 0x11})


def test_acknowledged_store_seen_by_later_bypass_load():
    trace = Trace()
    st = store(1, 1, {5: 0xAA})
    trace.accept(10, 0, st)
    trace.beat(20, 0, st)
    same_cycle = load(2, 1, scope=Scope.SYSTEM)
    trace.accept(20, 1, same_cycle)
    trace.load_rsp(24, 1, same_cycle, {5: 0x00})
    later = load(2, 2, scope=Scope.DEVICE)
    trace.accept(21, 1, later)
    with pytest.raises(AssertionError, match="cu 1 warp 2 tag 2 load: byte 0x4005 read 0x00"):
        trace.load_rsp(25, 1, later, {5: 0x00})


def test_unrequested_sectors_are_not_checked():
    trace = Trace()
    ld = load(2, 1, sectors=0x4)
    trace.accept(10, 0, ld)
    garbage = {offset: 0x5A for offset in range(LINE_BYTES) if not 64 <= offset < 96}
    trace.load_rsp(20, 0, ld, garbage)
    trace.sb.final_check()


def test_long_stale_history_of_other_cu():
    trace = Trace()
    for index in range(120):
        st = store(1, index, {5: index + 1})
        trace.accept(10 + 2 * index, 0, st)
        trace.beat(11 + 2 * index, 0, st)
    stale = load(2, 1)
    trace.accept(300, 1, stale)
    trace.load_rsp(305, 1, stale, {5: 0x00})
    middle = load(2, 2)
    trace.accept(306, 1, middle)
    trace.load_rsp(310, 1, middle, {5: 60})
    wrong = load(2, 3)
    trace.accept(311, 1, wrong)
    with pytest.raises(AssertionError, match="byte 0x4005 read 0xee"):
        trace.load_rsp(315, 1, wrong, {5: 0xEE})

    bypass = load(3, 1, scope=Scope.DEVICE)
    trace.accept(320, 1, bypass)
    trace.load_rsp(325, 1, bypass, {5: 120})
    after = load(2, 4)
    trace.accept(330, 1, after)
    with pytest.raises(AssertionError, match="allowed {0x78}"):
        trace.load_rsp(335, 1, after, {5: 60})


# Response structure

def test_missing_response():
    trace = Trace()
    ld = load(2, 1, sectors=0xF)
    trace.accept(10, 0, ld)
    with pytest.raises(AssertionError, match="1 requests never answered: cu 0 warp 2 tag 1 load"):
        trace.sb.final_check()
    trace.load_rsp(20, 0, ld)
    trace.sb.final_check()


def test_duplicate_response():
    trace = Trace()
    st = store(1, 1, {5: 0xAA})
    trace.accept(10, 0, st)
    trace.beat(20, 0, st)
    with pytest.raises(AssertionError, match="nothing outstanding"):
        trace.beat(21, 0, st)


def test_wrong_beat_count():
    trace = Trace()
    ld = load(2, 1, sectors=0xF)
    trace.accept(10, 0, ld)
    with pytest.raises(AssertionError, match="beat 0 of 2 .* has last 1"):
        trace.beat(20, 0, ld, half=0, last=1)

    trace = Trace()
    ld = load(2, 1, sectors=0x1)
    trace.accept(10, 0, ld)
    with pytest.raises(AssertionError, match="beat 0 of 1 .* has last 0"):
        trace.beat(20, 0, ld, half=0, last=0)

    trace = Trace()
    ld = load(2, 1, sectors=0x9)
    trace.accept(10, 0, ld)
    with pytest.raises(AssertionError, match="has half 1, expected 0"):
        trace.beat(20, 0, ld, half=1, last=0)

    trace = Trace()
    st = store(1, 1, {100: 1})
    trace.accept(10, 0, st)
    with pytest.raises(AssertionError, match="has half 1, expected 0"):
        trace.beat(20, 0, st, half=1)


def test_interleaved_responses_pass():
    trace = Trace()
    first = load(2, 1, sectors=0xF)
    second = load(3, 1, sectors=0xC)
    trace.accept(10, 0, first)
    trace.accept(11, 0, second)
    trace.beat(20, 0, first, half=0, last=0, data=bytes(BEAT_BYTES))
    trace.beat(21, 0, second, half=1, last=1, data=bytes(BEAT_BYTES))
    trace.beat(22, 0, first, half=1, last=1, data=bytes(BEAT_BYTES))
    trace.sb.final_check()
    assert trace.sb.stats["loads"] == 2


# Atomics

def test_atomic_chain_value_used_twice():
    memory = word_memory(8, 5)
    trace = Trace(memory)
    first = atomic(1, 1, 8, Aop.ADD, 1)
    second = atomic(1, 1, 8, Aop.ADD, 1)
    trace.accept(10, 0, first)
    trace.accept(11, 1, second)
    trace.atomic_rsp(20, 0, first, 5)
    trace.atomic_rsp(21, 1, second, 6)
    trace.sb.final_check()

    trace = Trace(memory)
    trace.accept(10, 0, first)
    trace.accept(11, 1, second)
    trace.atomic_rsp(20, 0, first, 5)
    with pytest.raises(AssertionError, match="atomic: old value 0x5 of word 0x4008 was already returned"):
        trace.atomic_rsp(21, 1, second, 5)


def test_atomic_chain_with_repeated_values():
    memory = word_memory(8, 5)
    trace = Trace(memory)
    requests = [atomic(1, tag, 8, Aop.CAS, 9, compare=7) for tag in range(3)]
    for cu, req in enumerate(requests):
        trace.accept(10 + cu, cu, req)
    for cu, req in enumerate(requests):
        trace.atomic_rsp(20 + cu, cu, req, 5)
    trace.sb.final_check()


def test_atomic_chain_cycle_rejected():
    trace = Trace()
    first = atomic(1, 1, 8, Aop.XCHG, 1)
    second = atomic(1, 1, 8, Aop.XCHG, 2)
    trace.accept(10, 0, first)
    trace.accept(11, 1, second)
    trace.atomic_rsp(20, 0, first, 2)
    trace.atomic_rsp(21, 1, second, 1)
    with pytest.raises(AssertionError, match="do not form one serial chain"):
        trace.sb.final_check()


def test_atomic_torn_old_value_rejected():
    trace = Trace(word_memory(8, 0x11111111))
    first = atomic(1, 1, 8, Aop.XCHG, 0x22222222)
    second = atomic(1, 1, 8, Aop.XCHG, 0x33333333)
    trace.accept(10, 0, first)
    trace.accept(11, 1, second)
    trace.atomic_rsp(20, 0, first, 0x11111111)
    with pytest.raises(AssertionError, match="not the whole word of any write"):
        trace.atomic_rsp(21, 1, second, 0x11112222)


def test_atomic_reads_acknowledged_store():
    trace = Trace(word_memory(8, 5))
    st = store(2, 1, {8: 0x40, 9: 0, 10: 0, 11: 0})
    trace.accept(10, 0, st)
    trace.beat(15, 0, st)
    add = atomic(1, 1, 8, Aop.ADD, 1)
    trace.accept(16, 1, add)
    with pytest.raises(AssertionError, match="allowed {0x40}"):
        trace.atomic_rsp(20, 1, add, 5)


def test_load_waits_for_unanswered_atomic():
    trace = Trace(word_memory(8, 5))
    add = atomic(1, 1, 8, Aop.ADD, 3)
    trace.accept(10, 0, add)
    ld = load(2, 1, scope=Scope.DEVICE)
    trace.accept(12, 1, ld)
    trace.load_rsp(15, 1, ld, {8: 8})
    assert trace.sb.stats["deferred"] == 1
    trace.atomic_rsp(20, 0, add, 5)
    trace.sb.final_check()

    trace = Trace(word_memory(8, 5))
    trace.accept(10, 0, add)
    trace.accept(12, 1, ld)
    trace.load_rsp(15, 1, ld, {8: 9})
    with pytest.raises(AssertionError, match="cu 1 warp 2 tag 1 load: byte 0x4008 read 0x09"):
        trace.atomic_rsp(20, 0, add, 5)


def test_fp_atomics_follow_softfloat():
    assert atomic_result(Aop.FADD32, 4, 0x3F800000, 0x40000000) == 0x40400000
    assert atomic_result(Aop.FADD32, 4, 0x7F800000, 0xFF800000) == 0x7FC00000
    assert atomic_result(Aop.FADD32, 4, 0xFFC00123, 0x3F800000) == 0x7FC00000
    assert atomic_result(Aop.FADD32, 4, 0x00000001, 0x00000001) == 0x00000002
    assert atomic_result(Aop.FADD16X2, 4, 0x3C007C00, 0x3C00FC00) == 0x40007E00
    assert atomic_result(Aop.SMIN, 4, 0xFFFFFFFF, 1) == 0xFFFFFFFF
    assert atomic_result(Aop.UMIN, 4, 0xFFFFFFFF, 1) == 1
    assert atomic_result(Aop.ADD, 8, (1 << 64) - 1, 2) == 1

    trace = Trace(word_memory(8, 0x7F800000))
    nan = atomic(1, 1, 8, Aop.FADD32, 0xFF800000)
    trace.accept(10, 0, nan)
    trace.atomic_rsp(20, 0, nan, 0x7F800000)
    after = atomic(1, 2, 8, Aop.FADD32, 0x3F800000)
    trace.accept(21, 0, after)
    with pytest.raises(AssertionError, match="read 0xff"):
        trace.atomic_rsp(30, 0, after, 0xFFC00000)


def test_cas_uses_compare_in_other_sector():
    trace = Trace(word_memory(40, 7))
    cas = atomic(1, 1, 40, Aop.CAS, 9, compare=7)
    trace.accept(10, 0, cas)
    trace.atomic_rsp(20, 0, cas, 7)
    ld = load(2, 1, sectors=0x2, scope=Scope.DEVICE)
    trace.accept(21, 1, ld)
    trace.load_rsp(30, 1, ld, {40: 9})
    trace.sb.final_check()


def test_hot_word_fp_chain():
    trace = Trace()
    rng = random.Random(3)
    value = 0
    queues = [[] for _ in range(4)]
    for tag in range(200):
        req = atomic(tag % 48, tag, 16, Aop.FADD32, 0x3F800000 + rng.randrange(1 << 20))
        trace.accept(10 + tag, tag % 4, req)
        queues[tag % 4].append(req)

    # Any interleaving that keeps each CU's own atomics in acceptance order
    order = []
    while any(queues):
        cu = rng.choice([index for index, queue in enumerate(queues) if queue])
        order.append((cu, queues[cu].pop(0)))
    for index, (cu, req) in enumerate(order):
        operand = int.from_bytes(req.data[16:20], "little")
        trace.atomic_rsp(300 + index, cu, req, value)
        value = atomic_result(Aop.FADD32, 4, value, operand)
    trace.sb.final_check()
    assert trace.sb.stats["atomics_checked"] == 200


# Errors

MALFORMED = [
    Request(warp=1, tag=1, op=5),
    Request(warp=48, tag=1, op=Op.LOAD, sectors=1),
    Request(warp=1, tag=1, op=Op.LOAD, sectors=1, scope=3),
    Request(warp=1, tag=1, op=Op.LOAD, sectors=0),
    Request(warp=1, tag=1, op=Op.LOAD, sectors=1, sem=Sem.RELEASE),
    Request(warp=1, tag=1, op=Op.STORE, sectors=1, be=1 << 40),
    Request(warp=1, tag=1, op=Op.STORE, sectors=1, be=1, sem=Sem.ACQ_REL),
    Request(warp=1, tag=1, op=Op.FENCE, sem=Sem.RELAXED),
    Request(warp=1, tag=1, op=Op.ATOMIC, aop=12, sectors=1, be=0xF),
    Request(warp=1, tag=1, op=Op.ATOMIC, aop=Aop.FADD32, asize=1, sectors=1, be=0xFF),
    Request(warp=1, tag=1, op=Op.ATOMIC, aop=Aop.ADD, sectors=1, be=0x1E),
    Request(warp=1, tag=1, op=Op.ATOMIC, aop=Aop.ADD, sectors=3, be=0xF),
    Request(warp=1, tag=1, op=Op.ATOMIC, aop=Aop.ADD, sectors=2, be=0xF),
    Request(warp=1, tag=1, op=Op.ATOMIC, aop=Aop.ADD, asize=1, sectors=1, be=0xFF0),
]


@pytest.mark.parametrize("req", MALFORMED)
def test_malformed_requests_expect_error(req):
    trace = Trace()
    trace.accept(10, 0, req)
    trace.beat(20, 0, req, err=1)
    trace.sb.final_check()

    trace = Trace()
    trace.accept(10, 0, req)
    with pytest.raises(AssertionError, match="expected an error"):
        trace.beat(20, 0, req)


def test_malformed_store_has_no_effect():
    trace = Trace()
    bad = store(1, 1, {5: 0xAA}, sectors=0x2)
    trace.accept(10, 0, bad)
    trace.beat(12, 0, bad, err=1)
    ld = load(2, 1, scope=Scope.DEVICE)
    trace.accept(20, 0, ld)
    with pytest.raises(AssertionError, match="allowed {0x00}"):
        trace.load_rsp(25, 0, ld, {5: 0xAA})


def test_units_not_built_expect_error():
    trace = Trace(scope_built=False, atomics_built=False)
    requests = [atomic(1, 1, 8, Aop.ADD, 1, scope=Scope.WG), fence(2, 1),
                load(3, 1, sem=Sem.ACQUIRE), store(4, 1, {0: 1}, sem=Sem.RELEASE)]
    for cycle, req in enumerate(requests):
        trace.accept(10 + cycle, 0, req)
        trace.beat(20 + cycle, 0, req, err=1)
    relaxed = load(5, 1)
    trace.accept(30, 0, relaxed)
    with pytest.raises(AssertionError, match="unexpected error"):
        trace.beat(35, 0, relaxed, err=1)

    trace = Trace(scope_built=True, atomics_built=False)
    trace.accept(10, 0, fence(2, 1))
    with pytest.raises(AssertionError, match="expected an error .atomic unit not built"):
        add = atomic(1, 1, 8, Aop.ADD, 1)
        trace.accept(11, 0, add)
        trace.atomic_rsp(20, 0, add, 0)


def test_error_beat_structure():
    trace = Trace()
    bad = Request(warp=1, tag=1, op=6)
    trace.accept(10, 0, bad)
    with pytest.raises(AssertionError, match="without last"):
        trace.beat(20, 0, bad, err=1, last=0)

    trace = Trace()
    ld = load(2, 1, sectors=0xF)
    trace.accept(10, 0, ld)
    trace.beat(20, 0, ld, half=0, last=0)
    with pytest.raises(AssertionError, match="error beat .* after 1 data beats"):
        trace.beat(21, 0, ld, half=1, err=1)


def test_declared_and_read_errors():
    trace = Trace()
    trace.sb.expect_error(0, 2, 1)
    ld = load(2, 1)
    trace.accept(10, 0, ld)
    trace.beat(20, 0, ld, err=1)

    trace.sb.read_error_lines.add(LINE)
    add = atomic(1, 1, 8, Aop.ADD, 1)
    trace.accept(30, 0, add)
    trace.beat(40, 0, add, err=1)
    after = atomic(1, 2, 8, Aop.ADD, 1)
    trace.accept(41, 1, after)
    trace.atomic_rsp(50, 1, after, 0)
    trace.sb.final_check()
    assert trace.sb.stats["read_errors"] == 1


# Release and acquire

def message_passing(trace, data_ack, acquire_accept, acquire_rsp):
    """Data store, flag store-release on CU 0, load-acquire of the flag on CU 1, in cycle order."""
    data = store(1, 1, {5: 0xAA})
    flag = store(1, 2, {64: 1}, scope=Scope.DEVICE, sem=Sem.RELEASE)
    acquire = load(7, 1, sectors=0x4, scope=Scope.DEVICE, sem=Sem.ACQUIRE)
    events = [
        (10, lambda: trace.accept(10, 0, data)),
        (11, lambda: trace.accept(11, 0, flag)),
        (acquire_accept, lambda: trace.accept(acquire_accept, 1, acquire)),
        (acquire_rsp, lambda: trace.load_rsp(acquire_rsp, 1, acquire, {64: 1})),
        (data_ack, lambda: trace.beat(data_ack, 0, data)),
        (data_ack + 5, lambda: trace.beat(data_ack + 5, 0, flag)),
    ]
    for _, event in sorted(events, key=lambda item: item[0]):
        event()


def test_message_passing_release_acquire():
    trace = Trace()
    message_passing(trace, 30, 36, 40)
    ld = load(7, 2)
    trace.accept(41, 1, ld)
    trace.load_rsp(45, 1, ld, {5: 0xAA})
    trace.sb.final_check()
    assert trace.sb.stats["release_reads"] == 1

    trace = Trace()
    message_passing(trace, 30, 36, 40)
    ld = load(7, 2)
    trace.accept(41, 1, ld)
    with pytest.raises(AssertionError, match="cu 1 warp 7 tag 2 load: byte 0x4005 read 0x00"):
        trace.load_rsp(45, 1, ld, {5: 0x00})


def test_release_seen_before_older_store_acknowledged():
    trace = Trace()
    with pytest.raises(AssertionError, match="read release cu 0 warp 1 tag 2: older write cu 0 warp 1 tag 1"):
        message_passing(trace, 30, 20, 25)


def test_release_fence_waits_for_older_stores():
    trace = Trace()
    st = store(1, 1, {5: 0xAA})
    trace.accept(10, 0, st)
    rel = fence(1, 2)
    trace.accept(11, 0, rel)
    trace.beat(20, 0, rel)
    with pytest.raises(AssertionError, match="tag 2 release fence: older write cu 0 warp 1 tag 1"):
        trace.beat(25, 0, st)


def test_cu_contract():
    trace = Trace()
    acquire = load(3, 1, scope=Scope.DEVICE, sem=Sem.ACQUIRE)
    trace.accept(10, 0, acquire)
    other = load(4, 1)
    trace.accept(11, 0, other)
    with pytest.raises(AssertionError, match="still blocks the warp"):
        trace.accept(12, 0, load(3, 2))
    with pytest.raises(AssertionError, match="tag reused"):
        trace.accept(13, 0, load(4, 1))
    trace.load_rsp(20, 0, acquire)
    trace.accept(21, 0, load(3, 2))


# Release writes hidden by younger writes of their warp

def hidden_release_trace():
    """CU 0: store-release of warp 1 still held in the tile, a release atomic of warp 0 over
    byte 5, then acknowledged stores to byte 5 by warp 1 and, after it, warp 2."""
    trace = Trace()
    release = store(1, 1, {5: 0x11}, scope=Scope.DEVICE, sem=Sem.RELEASE)
    trace.accept(10, 0, release)
    reader = atomic(0, 1, 4, Aop.OR, 0, sem=Sem.RELEASE)
    trace.accept(11, 0, reader)
    same_warp = store(1, 2, {5: 0x22})
    trace.accept(12, 0, same_warp)
    trace.beat(14, 0, same_warp)
    other_warp = store(2, 1, {5: 0x33})
    trace.accept(13, 0, other_warp)
    trace.beat(15, 0, other_warp)
    return trace, trace.sb.pending[(0, 0, 1)].access


def test_held_reader_hides_release_behind_covered_younger_write():
    """The warp 1 store hides the warp's older release even though the warp 2 store already
    covers its byte. Port events never make a younger write must-see for a held reader (its
    bound is its acceptance), so the reader's bound is moved past both acknowledgments."""
    trace, access = hidden_release_trace()
    model = trace.sb.model
    want = lanes_of(1 << 5)
    log = model.logs[LINE]
    held = model._scan(log, 0, access.accept, 20, 20, frozenset(), want, 0, held=True)
    assert held.allowed(5) == {0x33}

    # A plain reader of another warp agrees, apart from the unanswered atomic
    plain = model._scan(log, 0, 20, 20, 20, frozenset(), want, 3)
    assert plain.allowed(5) == {0x33, None}

    access.bounds[LINE] = 20
    model._check_read(access, LINE, 20, 0x33 << 40, want, "held reader")
    with pytest.raises(AssertionError, match=r"held reader: byte 0x4005 read 0x11 at cycle 20, allowed {0x33}"):
        model._check_read(access, LINE, 20, 0x11 << 40, want, "held reader")


def test_held_reader_may_read_release_passed_by_unseen_writes():
    """With its real bound the same reader may still return the held release."""
    trace, access = hidden_release_trace()
    trace.atomic_rsp(20, 0, trace.sb.pending[(0, 0, 1)].req, 0x11 << 8)
    trace.beat(21, 0, trace.sb.pending[(0, 1, 1)].req)
    trace.sb.final_check()


# Host memory

def system_acquire(trace, cycle, cu, warp, tag=9, scope=Scope.SYSTEM):
    """An acquire fence accepted at cycle that answers four cycles later."""
    acquire = fence(warp, tag, sem=Sem.ACQUIRE, scope=scope)
    trace.accept(cycle, cu, acquire)
    trace.beat(cycle + 4, cu, acquire)


def test_host_write_old_or_new_without_system_acquire():
    """The L2 and L1 can hold the line from before the host write."""
    for scope, value in ((Scope.WG, 0x00), (Scope.DEVICE, 0x00), (Scope.SYSTEM, 0xAA)):
        trace = Trace()
        trace.host_write(10, {5: 0xAA})
        system_acquire(trace, 12, 1, 3, scope=Scope.DEVICE)
        ld = load(3, 1, scope=scope)
        trace.accept(20, 1, ld)
        trace.load_rsp(25, 1, ld, {5: value})
        trace.sb.final_check()


def test_host_write_seen_after_system_acquire():
    for scope in (Scope.WG, Scope.DEVICE, Scope.SYSTEM):
        trace = Trace()
        trace.host_write(10, {5: 0xAA})
        system_acquire(trace, 11, 1, 3)
        ld = load(3, 1, scope=scope)
        trace.accept(16, 1, ld)
        with pytest.raises(AssertionError, match="byte 0x4005 read 0x00 at cycle 20, allowed {0xaa}"):
            trace.load_rsp(20, 1, ld, {5: 0x00})


def test_host_write_during_system_acquire_not_required():
    """The acquire was accepted in the cycle of the host write, so it need not see it."""
    trace = Trace()
    trace.host_write(11, {5: 0xAA})
    system_acquire(trace, 11, 1, 3)
    ld = load(3, 1, scope=Scope.DEVICE)
    trace.accept(16, 1, ld)
    trace.load_rsp(20, 1, ld, {5: 0x00})
    trace.sb.final_check()


def test_system_acquire_obliges_its_own_warp_only():
    trace = Trace()
    trace.host_write(10, {5: 0xAA})
    system_acquire(trace, 11, 1, 4)
    ld = load(3, 1, scope=Scope.DEVICE)
    trace.accept(16, 1, ld)
    trace.load_rsp(20, 1, ld, {5: 0x00})
    trace.sb.final_check()


def test_host_write_follows_acknowledged_store():
    trace = Trace()
    st = store(1, 1, {5: 0x11})
    trace.accept(10, 0, st)
    trace.beat(15, 0, st)
    trace.host_write(20, {5: 0x22})
    ld = load(3, 1, scope=Scope.DEVICE)
    trace.accept(21, 1, ld)
    trace.load_rsp(25, 1, ld, {5: 0x11})
    system_acquire(trace, 26, 1, 3)
    for tag, value in ((2, 0x11), (3, 0x00)):
        stale = load(3, tag, scope=Scope.DEVICE)
        trace.accept(31 + tag, 1, stale)
        with pytest.raises(AssertionError, match="allowed {0x22}"):
            trace.load_rsp(40 + tag, 1, stale, {5: value})


def test_store_follows_completed_host_write():
    trace = Trace()
    trace.host_write(10, {5: 0x22})
    st = store(1, 1, {5: 0x11})
    trace.accept(12, 0, st)
    trace.beat(20, 0, st)
    system_acquire(trace, 21, 1, 3)
    ld = load(3, 1, scope=Scope.DEVICE)
    trace.accept(26, 1, ld)
    with pytest.raises(AssertionError, match="allowed {0x11}"):
        trace.load_rsp(30, 1, ld, {5: 0x22})


def test_host_write_racing_store_either_order():
    for value in (0x11, 0x22):
        trace = Trace()
        st = store(1, 1, {5: 0x11})
        trace.accept(10, 0, st)
        trace.host_write(12, {5: 0x22})
        trace.beat(20, 0, st)
        system_acquire(trace, 21, 1, 3)
        ld = load(3, 1, scope=Scope.DEVICE)
        trace.accept(26, 1, ld)
        trace.load_rsp(30, 1, ld, {5: value})
        stale = load(3, 2, scope=Scope.DEVICE)
        trace.accept(27, 1, stale)
        with pytest.raises(AssertionError, match="allowed {0x11, 0x22}"):
            trace.load_rsp(31, 1, stale, {5: 0x00})


def test_host_reads_acknowledged_store():
    trace = Trace()
    st = store(1, 1, {5: 0x11})
    trace.accept(10, 0, st)
    trace.host_read(12, {5: 0x00})
    trace.host_read(13, {5: 0x11})
    trace.beat(20, 0, st)
    with pytest.raises(AssertionError, match="host read: byte 0x4005 read 0x00 at cycle 20, allowed {0x11}"):
        trace.host_read(20, {5: 0x00})
    trace.host_write(25, {5: 0x33})
    with pytest.raises(AssertionError, match="allowed {0x33}"):
        trace.host_read(25, {5: 0x11})
    assert trace.sb.host_allowed_values(BYTE) == {0x33}


def test_host_reads_acknowledged_atomic_result():
    trace = Trace(word_memory(4, 5))
    add = atomic(1, 1, 4, Aop.ADD, 3)
    trace.accept(10, 0, add)
    trace.host_read(12, {4: 0x05})
    trace.host_read(13, {4: 0x08})
    trace.atomic_rsp(20, 0, add, 5)
    with pytest.raises(AssertionError, match="allowed {0x08}"):
        trace.host_read(21, {4: 0x05})


def test_reset_keeps_host_writes():
    trace = Trace()
    trace.host_write(10, {5: 0xAA})
    trace.sb.on_reset(15, trace.read)
    ld = load(3, 1, scope=Scope.DEVICE)
    trace.accept(90, 1, ld)
    with pytest.raises(AssertionError, match="allowed {0xaa}"):
        trace.load_rsp(95, 1, ld, {5: 0x00})


# Reset

def test_reset_abandons_and_rereads_memory():
    trace = Trace()
    st = store(1, 1, {5: 0xAA})
    trace.accept(10, 0, st)
    ld = load(2, 1, scope=Scope.DEVICE)
    trace.accept(11, 1, ld)
    trace.sb.on_reset(15, lambda addr: 0x77 if addr == BYTE else 0)
    assert trace.sb.stats["abandoned"] == 2
    with pytest.raises(AssertionError, match="nothing outstanding"):
        trace.beat(30, 0, st)
    after = load(2, 1, scope=Scope.DEVICE)
    trace.accept(90, 1, after)
    trace.load_rsp(95, 1, after, {5: 0x77})
    trace.sb.final_check()
    wrong = load(2, 2, scope=Scope.DEVICE)
    trace.accept(96, 1, wrong)
    with pytest.raises(AssertionError, match="allowed {0x77}"):
        trace.load_rsp(99, 1, wrong, {5: 0xAA})


def test_allowed_values_and_watch():
    trace = Trace()
    first = store(1, 1, {5: 0x11})
    trace.accept(10, 0, first)
    trace.beat(20, 0, first)
    second = store(1, 2, {5: 0x22})
    trace.accept(21, 0, second)
    assert trace.sb.allowed_values(1, load(2, 1, scope=Scope.DEVICE), BYTE) == {0x11, 0x22}
    assert trace.sb.allowed_values(1, load(2, 1), BYTE) == {0x00, 0x11, 0x22}
    assert trace.sb.allowed_values(0, load(2, 1), BYTE) == {0x22}
    ld = load(2, 1, scope=Scope.DEVICE)
    trace.accept(22, 1, ld)
    trace.sb.watch(1, 2, 1, "r0", BYTE, size=1)
    trace.load_rsp(30, 1, ld, {5: 0x22})
    trace.sb.count_outcome(("r0", trace.sb.observed["r0"]))
    assert trace.sb.stats["outcomes"][("r0", 0x22)] == 1


# Random traces from a behavioural system

class CacheSystem:
    """Four write-through L1s over one L2, obeying the ordering rules, with optional faults.
    With host set, every line is a window line: the L2 writes stores through to host memory at
    once, the host reads and writes that memory, and a system-scope acquire advances the
    generation after its own access, so that the next access to an older line refetches it."""

    def __init__(self, seed, cycles, lines=6, rate=0.5, fault=None, scope=True, reset_at=None, host=False,
                 warps=48):
        self.rng = random.Random(seed)
        self.reset_at = reset_at
        self.cycles = cycles
        self.rate = rate
        self.fault = fault
        self.scope = scope
        self.lines = [0x10000 + 0x80 * self.rng.randrange(4096) for _ in range(lines)]
        self.initial = {}
        for line in self.lines:
            for offset in range(LINE_BYTES):
                self.initial[line + offset] = self.rng.randrange(4)
        self.l2 = dict(self.initial)
        self.host = host
        self.warps = warps
        self.host_memory = dict(self.initial)
        self.line_generation = {line: 0 for line in self.lines}
        self.generation = 0
        self.l1 = [{} for _ in range(4)]
        self.invalidated = {}
        self.cleared = [-1] * 4
        self.last_perform = {}
        self.busy = {}
        self.writes = {}
        self.tags = {}
        self.events = []
        self.sequence = 0
        self.sb = Scoreboard(lambda addr: self.initial.get(addr, 0), scope_built=scope, atomics_built=True)

    def schedule(self, cycle, phase, action):
        self.sequence += 1
        heapq.heappush(self.events, (cycle, phase, self.sequence, action))

    def run(self):
        for cycle in range(self.cycles):
            if cycle == self.reset_at:
                self.reset(cycle)
            if self.host:
                self.host_access(cycle)
            for cu in self.rng.sample(range(4), 4):
                if self.rng.random() < self.rate:
                    self.issue(cycle, cu)
            while self.events and self.events[0][0] <= cycle:
                _, _, _, action = heapq.heappop(self.events)
                action()
        while self.events:
            _, _, _, action = heapq.heappop(self.events)
            action()
        self.sb.final_check()
        return self.sb.stats

    def reset(self, cycle):
        """Abandon everything in flight. Memory restarts from what the L2 held."""
        self.events = []
        self.l1 = [{} for _ in range(4)]
        self.last_perform = {}
        self.busy = {}
        self.writes = {}
        memory = dict(self.host_memory if self.host else self.l2)
        if self.host:
            self.l2 = dict(memory)
            self.line_generation = {line: 0 for line in self.lines}
            self.generation = 0
        self.sb.on_reset(cycle, lambda addr: memory.get(addr, 0))

    # Host

    def host_access(self, cycle):
        rng = self.rng
        roll = rng.random()
        addr = rng.choice(self.lines) + rng.randrange(LINE_BYTES - 8)
        length = rng.randint(1, 8)
        if roll < 0.08:
            data = bytes(rng.randrange(4) for _ in range(length))
            self.sb.on_host_write(cycle, addr, data)
            for index, value in enumerate(data):
                self.host_memory[addr + index] = value
        elif roll < 0.16:
            self.sb.check_host_read(cycle, addr, bytes(self.host_memory[addr + index] for index in range(length)))

    def refetch(self, line):
        """A line of an older generation is cleared and fetched from host memory."""
        if self.line_generation[line] != self.generation:
            for offset in range(LINE_BYTES):
                self.l2[line + offset] = self.host_memory[line + offset]
            self.line_generation[line] = self.generation

    def advance(self):
        if self.fault != "no generation":
            self.generation += 1

    def write_l2(self, addr, value):
        self.l2[addr] = value
        if self.host:
            self.host_memory[addr] = value

    # Requests

    def make_request(self, cu, warp, tag):
        rng = self.rng
        line = rng.choice(self.lines)
        roll = rng.random()
        sem = Sem.RELAXED
        if self.scope and roll < 0.05:
            scopes = [Scope.WG, Scope.DEVICE, Scope.SYSTEM] if self.host else [Scope.WG, Scope.DEVICE]
            return fence(warp, tag, sem=rng.choice([Sem.RELEASE, Sem.ACQUIRE, Sem.ACQ_REL]),
                         scope=rng.choice(scopes))
        if roll < 0.5:
            scope = rng.choice([Scope.WG, Scope.WG, Scope.DEVICE, Scope.SYSTEM])
            if self.scope and scope != Scope.WG and rng.random() < (0.3 if self.host else 0.1):
                sem = Sem.ACQUIRE
            return load(warp, tag, addr=line, sectors=rng.randrange(1, 16), scope=scope, sem=sem)
        if roll < 0.8:
            values = {}
            shape = rng.random()
            for sector in range(4):
                if rng.random() < 0.5:
                    continue
                for offset in range(SECTOR_BYTES * sector, SECTOR_BYTES * (sector + 1)):
                    if shape < 0.5 or rng.random() < 0.3:
                        values[offset] = rng.randrange(256)
            if not values:
                values[rng.randrange(LINE_BYTES)] = rng.randrange(256)
            if self.scope and rng.random() < 0.1:
                sem = Sem.RELEASE
            return store(warp, tag, values, addr=line, sem=sem)
        asize = rng.random() < 0.3
        aop = rng.randrange(10 if asize else 12)
        size = 8 if asize else 4
        offset = size * rng.randrange(LINE_BYTES // size // 4)
        if self.scope and rng.random() < 0.1:
            sem = rng.choice([Sem.ACQUIRE, Sem.RELEASE, Sem.ACQ_REL])
        return atomic(warp, tag, offset, aop, rng.randrange(4), asize=int(asize), compare=rng.randrange(4),
                      addr=line, scope=rng.choice([Scope.WG, Scope.DEVICE]), sem=sem)

    def issue(self, cycle, cu):
        free = [warp for warp in range(self.warps) if self.busy.get((cu, warp), -1) < cycle]
        if not free:
            return
        warp = self.rng.choice(free)
        tag = self.tags.get((cu, warp), 0)
        self.tags[(cu, warp)] = (tag + 1) % 256
        req = self.make_request(cu, warp, tag)
        self.sb.on_accept(cu, cycle, req)
        rng = self.rng
        line = req.line()
        older = [end for end in self.writes.get((cu, warp), []) if end > cycle]

        # Refresh at acceptance
        if req.op in (Op.STORE, Op.ATOMIC) or (req.op == Op.LOAD and req.scope != Scope.WG):
            for sector in range(4):
                if req.sectors >> sector & 1:
                    base = line + SECTOR_BYTES * sector
                    self.l1[cu].pop(base, None)
                    self.invalidated[(cu, base)] = cycle

        if req.op == Op.FENCE:
            start = cycle + 1
            if req.sem != Sem.ACQUIRE:
                start = max([start] + [end + 1 for end in older])
            respond = start + rng.randrange(4)
            self.schedule(respond, 2, lambda: self.respond_fence(cu, req, respond))
            self.busy[(cu, warp)] = respond
            return

        perform = max(cycle + 1 + rng.randrange(12), self.last_perform.get((cu, line), -1) + 1)
        if req.op != Op.LOAD and req.sem in (Sem.RELEASE, Sem.ACQ_REL) and self.fault != "early release":
            perform = max([perform] + [end + 1 for end in older])
        if self.fault != "reorder":
            self.last_perform[(cu, line)] = perform
        respond = perform + 1 + rng.randrange(12)
        if req.op == Op.LOAD and len(req.halves()) == 2:
            respond += 1
        if req.op != Op.LOAD:
            self.writes.setdefault((cu, warp), []).append(respond)
        if req.sem in (Sem.ACQUIRE, Sem.ACQ_REL):
            self.busy[(cu, warp)] = respond
        self.schedule(perform, 1, lambda: self.perform(cu, cycle, req, respond))

    def perform(self, cu, accept, req, respond):
        line = req.line()
        if self.host:
            self.refetch(line)
        if req.op == Op.STORE:
            for offset in range(LINE_BYTES):
                if req.be >> offset & 1:
                    self.write_l2(line + offset, req.data[offset])
            self.schedule(respond, 2, lambda: self.beat(cu, respond, req, 0, 1, bytes(BEAT_BYTES)))
            return
        if req.op == Op.ATOMIC:
            offset = (req.be & -req.be).bit_length() - 1
            size = 8 if req.asize else 4
            old = int.from_bytes(bytes(self.l2[line + offset + index] for index in range(size)), "little")
            operand = int.from_bytes(req.data[offset:offset + size], "little")
            compare = int.from_bytes(req.data[offset ^ 32:(offset ^ 32) + size], "little")
            new = atomic_result(req.aop, size, old, operand, compare)
            for index in range(size):
                self.write_l2(line + offset + index, new >> (8 * index) & 0xFF)
            if self.host and req.sem in (Sem.ACQUIRE, Sem.ACQ_REL) and req.scope == Scope.SYSTEM:
                self.advance()
            data = bytearray(self.rng.randbytes(BEAT_BYTES))
            data[offset % 64:offset % 64 + size] = old.to_bytes(size, "little")
            self.schedule(respond, 2, lambda: self.finish(cu, respond, req, offset // 64, bytes(data)))
            return

        # Loads
        data = bytearray(self.rng.randbytes(LINE_BYTES))
        for sector in range(4):
            if not req.sectors >> sector & 1:
                continue
            base = line + SECTOR_BYTES * sector
            if req.scope == Scope.WG and base in self.l1[cu]:
                chunk = self.l1[cu][base]
            else:
                chunk = bytes(self.l2[base + index] for index in range(SECTOR_BYTES))
                fresh = self.invalidated.get((cu, base), -1) < accept and self.cleared[cu] < accept
                if req.scope == Scope.WG and (fresh or self.fault == "stale fill"):
                    self.l1[cu][base] = chunk
            data[SECTOR_BYTES * sector:SECTOR_BYTES * (sector + 1)] = chunk
        if self.host and req.sem == Sem.ACQUIRE and req.scope == Scope.SYSTEM:
            self.advance()
        halves = req.halves()
        for index, half in enumerate(halves):
            cycle = respond - len(halves) + 1 + index
            last = int(index == len(halves) - 1)
            chunk = bytes(data[half * BEAT_BYTES:(half + 1) * BEAT_BYTES])
            if last:
                self.schedule(cycle, 2, lambda c=cycle, h=half, d=chunk: self.finish(cu, c, req, h, d))
            else:
                self.schedule(cycle, 2, lambda c=cycle, h=half, d=chunk: self.beat(cu, c, req, h, 0, d))

    def finish(self, cu, cycle, req, half, data):
        if req.sem in (Sem.ACQUIRE, Sem.ACQ_REL) and req.scope != Scope.WG:
            self.l1[cu].clear()
            self.cleared[cu] = cycle
        self.beat(cu, cycle, req, half, 1, data)

    def respond_fence(self, cu, req, cycle):
        if self.host and req.sem != Sem.RELEASE and req.scope == Scope.SYSTEM:
            self.advance()
        if req.sem != Sem.RELEASE and req.scope != Scope.WG:
            self.l1[cu].clear()
            self.cleared[cu] = cycle
        self.beat(cu, cycle, req, 0, 1, bytes(BEAT_BYTES))

    def beat(self, cu, cycle, req, half, last, data):
        self.sb.on_beat(cu, cycle, RspBeat(warp=req.warp, tag=req.tag, half=half, err=0, last=last,
                                           data=data))


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_random_legal_trace(seed):
    stats = CacheSystem(seed, cycles=1500, rate=0.6).run()
    assert stats["loads_checked"] > 1000
    assert stats["atomics_checked"] > 200
    assert stats["errors"] == 0


def test_random_legal_trace_with_reset():
    stats = CacheSystem(7, cycles=1500, rate=0.8, reset_at=700).run()
    assert stats["resets"] == 1
    assert stats["abandoned"] > 10


def test_random_legal_trace_relaxed_only():
    stats = CacheSystem(11, cycles=1500, lines=3, rate=0.9, scope=False).run()
    assert stats["bytes_checked"] > 10000


@pytest.mark.parametrize("fault", ["stale fill", "reorder", "early release"])
def test_random_faulty_trace_caught(fault):
    with pytest.raises(AssertionError):
        CacheSystem(5, cycles=3000, lines=3, rate=0.8, fault=fault).run()


@pytest.mark.parametrize("seed", [21, 22])
def test_random_legal_host_trace(seed):
    stats = CacheSystem(seed, cycles=1500, rate=0.6, host=True, warps=6).run()
    assert stats["host_writes"] > 50
    assert stats["host_bytes_checked"] > 200
    assert stats["loads_checked"] > 1000


def test_random_legal_host_trace_with_reset():
    stats = CacheSystem(23, cycles=1500, rate=0.8, reset_at=700, host=True, warps=6).run()
    assert stats["resets"] == 1


def test_random_host_trace_without_generation_caught():
    with pytest.raises(AssertionError, match="allowed"):
        CacheSystem(24, cycles=3000, lines=3, rate=0.8, fault="no generation", host=True, warps=4).run()
