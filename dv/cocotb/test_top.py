"""Rillet-L2 top-level tests."""

import json
import os
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from rl_env import (
    INIT_CYCLES,
    N_DRAM,
    Env,
    atomic,
    fence,
    line_of,
    load,
    store,
)
from rl_types import LINE_BYTES, N_CU, N_WARP, SECTOR_BYTES, Aop, Request, Scope, Sem, bank_of

FULL_LINE = (1 << LINE_BYTES) - 1
SECTOR_MASK = (1 << SECTOR_BYTES) - 1


# Helpers


def record_figure(label, value, required, unit):
    path = os.environ.get("RL_FIGURES")
    if not path:
        return
    figures = {}
    if os.path.exists(path):
        with open(path) as handle:
            figures = json.load(handle)
    figures[label] = {"value": value, "required": required, "unit": unit}
    with open(path, "w") as handle:
        json.dump(figures, handle)


def lines_from(la, count):
    return [line_of(la + index) for index in range(count)]


def l2_set_mates(line, count):
    """Lines of the same L2 bank and set as line (and of the same L1 set)."""
    la = line >> 7
    bank = bank_of(line)
    mates = []
    step = 1
    while len(mates) < count:
        candidate = line_of(la + 256 * step)
        if bank_of(candidate) == bank:
            mates.append(candidate)
        step += 1
    return mates


def random_be(rng, sectors, style=None):
    """Byte mask over the requested sectors: full, sparse or empty per sector."""
    be = 0
    for sector in range(4):
        if not sectors >> sector & 1:
            continue
        pick = style or rng.choices(("full", "sparse", "empty"), (3, 6, 1))[0]
        if pick == "full":
            bits = SECTOR_MASK
        elif pick == "sparse":
            bits = rng.getrandbits(SECTOR_BYTES) & rng.getrandbits(SECTOR_BYTES)
        else:
            bits = 0
        be |= bits << (SECTOR_BYTES * sector)
    return be


def random_store(rng, warp, line, sectors=None, style=None):
    if sectors is None:
        sectors = rng.randint(1, 15)
    be = random_be(rng, sectors, style)
    return store(warp, line | rng.randrange(LINE_BYTES), be, rng.randbytes(LINE_BYTES), sectors=sectors)


def random_atomic(rng, warp, line):
    aop = rng.randrange(12)
    asize = 0 if aop >= Aop.FADD32 else rng.randrange(2)
    size = 8 if asize else 4
    offset = rng.randrange(LINE_BYTES // size) * size
    return atomic(warp, line, offset, aop, rng.getrandbits(8 * size), asize=asize,
                  compare=rng.getrandbits(8 * size), scope=rng.choice((Scope.WG, Scope.DEVICE, Scope.SYSTEM)))


def scoped_request(rng, warp, line):
    """A fence or a non-relaxed access, all answered with an error while the scope engine is absent."""
    kind = rng.randrange(5)
    scope = rng.choice((Scope.WG, Scope.DEVICE, Scope.SYSTEM))
    if kind == 0:
        return fence(warp, sem=rng.choice((Sem.ACQUIRE, Sem.RELEASE, Sem.ACQ_REL)), scope=scope)
    if kind == 1:
        return load(warp, line, scope=scope, sem=Sem.ACQUIRE, sectors=rng.randint(1, 15))
    if kind == 2:
        req = random_store(rng, warp, line)
        req.sem = Sem.RELEASE
        req.scope = scope
        return req
    req = random_atomic(rng, warp, line)
    req.sem = rng.choice((Sem.ACQUIRE, Sem.RELEASE, Sem.ACQ_REL))
    return req


def malformed_requests(rng, line):
    """One request of every malformed kind, each with the beat halves to drive."""
    cases = []
    for op in (4, 5, 6, 7):
        cases.append((Request(warp=rng.randrange(N_WARP), tag=None, op=op, addr=line, sectors=0xF), None))
    for aop in (12, 13, 14, 15):
        cases.append((atomic(rng.randrange(N_WARP), line, 8, aop, 1), None))
    cases.append((atomic(rng.randrange(N_WARP), line, 16, Aop.FADD32, 0x3F800000, asize=1), None))
    cases.append((atomic(rng.randrange(N_WARP), line, 16, Aop.FADD16X2, 0x3C003C00, asize=1), None))
    cases.append((load(rng.randrange(N_WARP), line, scope=3), None))
    cases.append((store(rng.randrange(N_WARP), line, SECTOR_MASK, bytes(range(LINE_BYTES)), scope=3), None))
    cases.append((load(48, line), None))
    cases.append((store(63, line, FULL_LINE, bytes(LINE_BYTES)), None))
    cases.append((load(rng.randrange(N_WARP), line, sectors=0), None))
    cases.append((store(rng.randrange(N_WARP), line, SECTOR_MASK, bytes(LINE_BYTES), sectors=0), [0]))
    empty_atomic = atomic(rng.randrange(N_WARP), line, 0, Aop.ADD, 1)
    empty_atomic.sectors = 0
    cases.append((empty_atomic, [0]))
    # Store byte masks outside the sector mask, one in each half
    cases.append((store(rng.randrange(N_WARP), line, SECTOR_MASK << 32 | 1, bytes(LINE_BYTES), sectors=0x1), None))
    cases.append((store(rng.randrange(N_WARP), line, 0xFF << 96, bytes(LINE_BYTES), sectors=0x4), None))
    # Atomics that are not one naturally aligned word of their size in their sector
    misaligned = atomic(rng.randrange(N_WARP), line, 8, Aop.ADD, 1)
    misaligned.be = 0xF << 10
    cases.append((misaligned, None))
    misaligned64 = atomic(rng.randrange(N_WARP), line, 8, Aop.ADD, 1, asize=1)
    misaligned64.be = 0xFF << 4
    cases.append((misaligned64, None))
    wide = atomic(rng.randrange(N_WARP), line, 8, Aop.ADD, 1)
    wide.be = 0xFF << 8
    cases.append((wide, None))
    two_sectors = atomic(rng.randrange(N_WARP), line, 8, Aop.ADD, 1)
    two_sectors.sectors = 0x3
    cases.append((two_sectors, None))
    wrong_sector = atomic(rng.randrange(N_WARP), line, 8, Aop.ADD, 1)
    wrong_sector.sectors = 0x2
    cases.append((wrong_sector, None))
    wrong_half = atomic(rng.randrange(N_WARP), line, 8, Aop.ADD, 1)
    wrong_half.sectors = 0x4
    cases.append((wrong_half, [0]))
    # Semantics that make no sense for the opcode
    for sem in (Sem.ACQUIRE, Sem.ACQ_REL):
        cases.append((store(rng.randrange(N_WARP), line, FULL_LINE, bytes(LINE_BYTES), sem=sem), None))
    for sem in (Sem.RELEASE, Sem.ACQ_REL):
        cases.append((load(rng.randrange(N_WARP), line, sem=sem), None))
    cases.append((fence(rng.randrange(N_WARP), sem=Sem.RELAXED), None))
    return cases


async def setup(dut, seed, latency=0):
    env = Env(dut, seed)
    await env.start(latency)
    return env


async def check_loads_of(env, lines, scope=Scope.DEVICE):
    """Bypass loads of every line from every CU; the scoreboard checks the values."""
    for line in lines:
        for cu in range(N_CU):
            env.submit(cu, load(env.rng.randrange(N_WARP), line, scope=scope))
    await env.drain()


def assert_no_errors(responses, what):
    failed = [response for response in responses if response.err]
    assert not failed, f"{what}: {len(failed)} responses carry err"


# Directed tests


@cocotb.test()
async def test_l1_hit_miss(dut):
    env = await setup(dut, 11, latency=40)
    lines = lines_from(0x1000, 16)
    env.fill_random(lines)

    # Cold misses, one fetch of the whole line each
    issues = [env.submit(0, load(index % N_WARP, line)) for index, line in enumerate(lines)]
    await env.drain()
    assert_no_errors([issue.response for issue in issues], "cold loads")
    for line in lines:
        reads = env.monitor.reads_of(line)
        assert len(reads) == 1, f"line {line:#x}: {len(reads)} DRAM reads for one cold miss"
        assert reads[0]["addr"] == line and reads[0]["len"] == 3, f"line {line:#x}: fetch {reads[0]}"

    # Hits in the L1 of CU 0, misses in the L1 of CU 1 that hit the L2
    for line in lines:
        env.submit(0, load(env.rng.randrange(N_WARP), line, sectors=env.rng.randint(1, 15)))
        env.submit(1, load(env.rng.randrange(N_WARP), line))
    await env.drain()
    for line in lines:
        assert len(env.monitor.reads_of(line)) == 1, f"line {line:#x}: refetched from DRAM"

    # Six lines in one four-way L1 set evict each other
    conflict = [line_of(0x2000 + 64 * index) for index in range(6)]
    env.fill_random(conflict)
    for _ in range(3):
        for line in conflict:
            env.submit(2, load(env.rng.randrange(N_WARP), line, sectors=env.rng.randint(1, 15)))
        await env.drain()
    await env.finish()


@cocotb.test()
async def test_merge_eight_warps(dut):
    env = await setup(dut, 12, latency=200)
    lines = lines_from(0x3000, 8)
    env.fill_random(lines)

    # Eight warps of each CU on one line, all while the fetch is in flight
    issues = []
    for cu in range(N_CU):
        for warp in range(8):
            issues.append(env.submit(cu, load(8 * cu + warp, lines[cu])))
    await env.drain()
    assert_no_errors([issue.response for issue in issues], "merged loads")
    for cu in range(N_CU):
        reads = env.monitor.reads_of(lines[cu])
        assert len(reads) == 1, f"CU {cu}: eight merged warps caused {len(reads)} DRAM reads"

    # Merges with mixed sector masks and a ninth warp
    for cu in range(N_CU):
        for warp in range(9):
            env.submit(cu, load(warp + 16, lines[4 + cu], sectors=env.rng.randint(1, 15)))
    await env.drain()
    await env.finish()


@cocotb.test()
async def test_bypass_loads(dut):
    env = await setup(dut, 13, latency=30)
    lines = lines_from(0x4000, 8)
    env.fill_random(lines)
    rng = env.rng

    for line in lines:
        # CU 0 holds the line in its L1
        await env.run(0, load(1, line))

        # Another CU stores, and the acknowledged store must be seen by bypass loads
        await env.run(1, random_store(rng, 2, line, style="sparse"))
        device = await env.run(0, load(3, line, scope=Scope.DEVICE))
        await env.run(2, random_store(rng, 4, line, style="sparse"))
        system = await env.run(0, load(5, line, scope=Scope.SYSTEM, sectors=rng.randint(1, 15)))
        assert_no_errors([device, system], "bypass loads")

        # The bypass load removed the L1 copy, so this workgroup load sees the store too
        await env.run(0, load(6, line))

    # Bypass loads of every scope mixed with stores from all CUs
    for _ in range(200):
        cu = rng.randrange(N_CU)
        line = rng.choice(lines)
        if rng.random() < 0.4:
            env.submit(cu, random_store(rng, rng.randrange(N_WARP), line))
        else:
            scope = rng.choice((Scope.WG, Scope.DEVICE, Scope.SYSTEM))
            env.submit(cu, load(rng.randrange(N_WARP), line, scope=scope, sectors=rng.randint(1, 15)))
    await env.drain()
    await env.finish()


@cocotb.test()
async def test_partial_store_full_read(dut):
    env = await setup(dut, 14, latency=60)
    rng = env.rng
    lines = lines_from(0x5000, 12)
    env.fill_random(lines)

    # Partial stores to lines the L2 does not hold, then full reads
    for index, line in enumerate(lines[:6]):
        await env.run(index % N_CU, random_store(rng, 1, line, style="sparse"))
    for index, line in enumerate(lines[:6]):
        env.submit((index + 1) % N_CU, load(2, line, scope=Scope.DEVICE))
        env.submit((index + 2) % N_CU, load(3, line))
    await env.drain()

    # Partial stores from two CUs, then a read that does not wait for them
    for line in lines[6:]:
        be = rng.getrandbits(LINE_BYTES)
        env.submit(0, store(4, line, be, rng.randbytes(LINE_BYTES), sectors=0xF))
        env.submit(1, store(5, line, ~be & FULL_LINE & rng.getrandbits(LINE_BYTES), rng.randbytes(LINE_BYTES),
                            sectors=0xF))
        env.submit(2, load(6, line, scope=Scope.DEVICE))
    await env.drain()
    await check_loads_of(env, lines)
    await env.finish()


@cocotb.test()
async def test_set_conflict_misses(dut):
    env = await setup(dut, 25, latency=20)
    rng = env.rng
    base = line_of(0x5800)
    lines = [base] + l2_set_mates(base, 31)
    env.fill_random(lines)

    # More misses to one L2 set than it has ways, all in flight together
    for count in (17, 20, 24, 32):
        for index, line in enumerate(lines[:count]):
            env.submit(index % N_CU, load(index % N_WARP, line, scope=Scope.DEVICE))
        await env.drain()

    # The same with workgroup loads and stores mixed in
    for index in range(96):
        line = rng.choice(lines)
        if rng.random() < 0.3:
            env.submit(index % N_CU, random_store(rng, rng.randrange(N_WARP), line))
        else:
            env.submit(index % N_CU, load(rng.randrange(N_WARP), line, scope=rng.choice((Scope.WG, Scope.DEVICE))))
    await env.drain()
    await check_loads_of(env, lines[:8])
    await env.finish()


async def evict_set(env, line, count=24, first_cu=1, wave=6):
    """Load other lines of the L2 set of line, a few at a time, until it has been replaced."""
    mates = l2_set_mates(line, count)
    env.fill_random(mates)
    for index, mate in enumerate(mates):
        env.submit((first_cu + index) % N_CU, load(index % N_WARP, mate, scope=Scope.DEVICE))
        if index % wave == wave - 1:
            await env.drain()
    return mates


@cocotb.test()
async def test_dirty_partial_eviction(dut):
    env = await setup(dut, 15, latency=20)
    rng = env.rng
    target = line_of(0x6000)
    env.fill_random([target])
    before = env.read_line(target)

    written = 0
    data = bytearray(before)
    for warp in range(3):
        req = random_store(rng, warp, target, sectors=0b0110, style="sparse")
        written |= req.be
        for byte in range(LINE_BYTES):
            if req.be >> byte & 1:
                data[byte] = req.data[byte]
        await env.run(0, req)

    await evict_set(env, target)
    await env.drain()
    await env.cycles(400)

    writes = env.monitor.writes_of(target)
    assert writes, f"line {target:#x} was not written back after 24 other lines filled its set"
    strobes = 0
    for beat, strb in enumerate(writes[-1]["strb"]):
        strobes |= strb << (32 * beat)
    assert written & ~strobes == 0, f"dirty bytes without strobe: {written & ~strobes:#x}"
    after = env.read_line(target)
    for byte in range(LINE_BYTES):
        if after[byte] != before[byte]:
            assert strobes >> byte & 1, f"byte {byte} changed without its strobe"
        assert after[byte] == data[byte], (f"DRAM byte {target + byte:#x}: {after[byte]:#04x}, "
                                           f"expected {data[byte]:#04x}")
    dut._log.info("write-back strobes %#034x for dirty bytes %#034x", strobes, written)
    await check_loads_of(env, [target])
    await env.finish()


@cocotb.test()
async def test_writeback_reread(dut):
    env = await setup(dut, 16, latency=150)
    rng = env.rng
    targets = [line_of(0x7000 + index) for index in range(4)]
    env.fill_random(targets)

    for index, target in enumerate(targets):
        await env.run(index, store(1, target, FULL_LINE, rng.randbytes(LINE_BYTES)))

        # Evict the dirty line, then load it while its write-back is in flight
        mates = l2_set_mates(target, 24)
        env.fill_random(mates)
        for start in range(0, len(mates), 6):
            for offset, mate in enumerate(mates[start:start + 6]):
                env.submit((index + offset) % N_CU, load(offset, mate, scope=Scope.DEVICE))
            while env.busy() and not env.monitor.writes_of(target):
                await RisingEdge(dut.clk)
            if env.monitor.writes_of(target):
                break
        assert env.monitor.writes_of(target), f"line {target:#x} was never written back"
        for _ in range(10):
            for cu in range(N_CU):
                env.submit(cu, load(rng.randrange(N_WARP), target, scope=Scope.DEVICE))
            await env.cycles(10)
        await env.drain()

        write_cycle = env.monitor.writes_of(target)[0]["cycle"]
        later = [read for read in env.monitor.reads_of(target) if read["cycle"] > write_cycle]
        assert later, f"line {target:#x} was not read again after its write-back"
    await env.finish()


@cocotb.test()
async def test_axi_read_error(dut):
    env = await setup(dut, 17, latency=100)
    bad, good = line_of(0x8000), line_of(0x8001)
    env.fill_random([bad, good])
    env.read_error_lines.add(bad)

    failing = [env.submit(0, load(warp, bad), expect_err=True) for warp in range(4)]
    failing.append(env.submit(1, load(9, bad, scope=Scope.DEVICE), expect_err=True))
    failing.append(env.submit(2, load(10, bad, sectors=0x4), expect_err=True))
    passing = [env.submit(3, load(11, good))]
    await env.drain()
    for issue in failing:
        assert issue.response.err, f"load of warp {issue.req.warp} on a failed fetch returned no error"
        assert len(issue.response.beats) == 1, "error response with more than one beat"
    assert_no_errors([issue.response for issue in passing], "load of a clean line")

    # Nothing was installed, so the next loads fetch again and succeed
    env.read_error_lines.clear()
    fetched = len(env.monitor.reads_of(bad))
    again = [env.submit(0, load(warp, bad)) for warp in range(4)]
    again.append(env.submit(1, load(9, bad, scope=Scope.DEVICE)))
    await env.drain()
    assert_no_errors([issue.response for issue in again], "loads after the error")
    assert len(env.monitor.reads_of(bad)) > fetched, "line was not fetched again after the read error"
    await check_loads_of(env, [bad, good])
    await env.finish()


@cocotb.test()
async def test_axi_write_error(dut):
    env = await setup(dut, 18, latency=30)
    rng = env.rng
    target = line_of(0x9000)
    env.fill_random([target])
    env.write_error_lines.add(target)
    await env.run(0, random_store(rng, 1, target, style="sparse"))
    await evict_set(env, target)
    await env.drain()
    await env.cycles(300)

    writes = env.monitor.writes_of(target)
    assert writes and writes[0]["resp"] == 2, f"no failed write-back of {target:#x} was seen"
    assert env.error_beats == 0, f"{env.error_beats} response beats carry err after a write error"

    # Traffic goes on normally
    env.write_error_lines.clear()
    for _ in range(100):
        line = rng.choice([target] + l2_set_mates(target, 4))
        if rng.random() < 0.5:
            env.submit(rng.randrange(N_CU), random_store(rng, rng.randrange(N_WARP), line))
        else:
            env.submit(rng.randrange(N_CU), load(rng.randrange(N_WARP), line, scope=Scope.DEVICE))
    await env.drain()
    assert env.error_beats == 0, "error response after a write error"
    await env.finish()


@cocotb.test()
async def test_malformed(dut):
    env = await setup(dut, 19, latency=10)
    rng = env.rng
    line = line_of(0xA000)
    env.fill_random([line])
    await env.run(0, load(0, line))

    cases = malformed_requests(rng, line)
    issues = []
    for index, (req, halves) in enumerate(cases):
        issues.append(env.submit(index % N_CU, req, expect_err=True, halves=halves))
    await env.drain()
    for issue in issues:
        response = issue.response
        assert response.err and len(response.beats) == 1, (
            f"malformed op {issue.req.op} aop {issue.req.aop} sectors {issue.req.sectors:#x} "
            f"be {issue.req.be:#x}: response {response}")

    # Nothing changed the line, and ordinary traffic still works
    await check_loads_of(env, [line])
    await check_loads_of(env, [line], scope=Scope.WG)
    await env.finish()


@cocotb.test()
async def test_scoped_requests(dut):
    env = await setup(dut, 20, latency=10)
    rng = env.rng
    lines = lines_from(0xB000, 4)
    env.fill_random(lines)
    for _ in range(60):
        env.submit(rng.randrange(N_CU), scoped_request(rng, rng.randrange(N_WARP), rng.choice(lines)))
        if rng.random() < 0.5:
            env.submit(rng.randrange(N_CU), load(rng.randrange(N_WARP), rng.choice(lines)))
    await env.drain()
    await check_loads_of(env, lines)
    await env.finish()


@cocotb.test()
async def test_atomic_operations(dut):
    env = await setup(dut, 21, latency=10)
    rng = env.rng
    lines = lines_from(0xC000, 4)
    env.fill_random(lines)
    for aop in range(12):
        for asize in ((0,) if aop >= Aop.FADD32 else (0, 1)):
            size = 8 if asize else 4
            offset = rng.randrange(LINE_BYTES // size) * size
            req = atomic(rng.randrange(N_WARP), rng.choice(lines), offset, aop, rng.getrandbits(8 * size),
                         asize=asize, compare=rng.getrandbits(8 * size),
                         scope=rng.choice((Scope.WG, Scope.DEVICE, Scope.SYSTEM)))
            env.submit(rng.randrange(N_CU), req)
    await env.drain()
    await check_loads_of(env, lines)
    await env.finish()


@cocotb.test()
async def test_reset_mshr_full(dut):
    env = await setup(dut, 22, latency=0)
    lines = lines_from(0xD000, 4 * 32)
    env.fill_random(lines)

    # Every CU: 32 lines, eight warps merged on each, with DRAM reads held
    env.hold_reads(True)
    for cu in range(N_CU):
        for index in range(32):
            for warp in range(8):
                env.submit(cu, load(warp + 8 * (index % 6), lines[32 * cu + index]))
    for _ in range(3000):
        await RisingEdge(dut.clk)
        if all(not cu.queue and cu.current is None for cu in env.cus):
            break
    waiting = sum(len(cu.outstanding) for cu in env.cus)
    dut._log.info("%d loads accepted and waiting when reset is asserted", waiting)

    await env.reset_assert()
    env.hold_reads(False)
    await env.reset_release(10)

    # No response may appear for the abandoned loads; the lines read back normally
    await env.cycles(400)
    await check_loads_of(env, lines[::4], scope=Scope.WG)
    await check_loads_of(env, lines[1::4])
    await env.finish()
    env.check_reset_faults()
    assert waiting == N_CU * 32 * 8, f"only {waiting} of {N_CU * 32 * 8} loads were accepted before reset"


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    env = await setup(dut, 23, latency=50)
    rng = env.rng
    lines = lines_from(0xE000, 8)
    env.fill_random(lines)

    # Reset with stores and loads in flight
    for _ in range(40):
        line = rng.choice(lines)
        env.submit(rng.randrange(N_CU), random_store(rng, rng.randrange(N_WARP), line))
        env.submit(rng.randrange(N_CU), load(rng.randrange(N_WARP), line))
    await env.cycles(120)
    await env.reset_assert()

    # Requests are valid in the first cycle after reset and held until ready rises
    first = [env.submit(cu, random_store(rng, 1, lines[cu], style="full")) for cu in range(N_CU)]
    following = [env.submit(cu, load(2, lines[cu])) for cu in range(N_CU)]
    await env.reset_release(6)
    released = env.cycle
    await RisingEdge(dut.clk)
    assert dut.cu_req_valid.value.to_unsigned() == (1 << N_CU) - 1, "requests not valid in the first cycle"
    await env.drain()
    for issue in first + following:
        assert not issue.response.err, "request after reset answered with err"
        assert issue.accept_cycle - released > 64, (
            f"accepted {issue.accept_cycle - released} cycles after reset, before the tag clear ended")
    await check_loads_of(env, lines)
    await env.finish()
    env.check_reset_faults()


@cocotb.test()
async def test_apb_host_idle(dut):
    env = await setup(dut, 24, latency=0)
    rng = env.rng

    # Every APB access here ends in its first access cycle; PSLVERR only where the
    # register map refuses it, and then with zero PRDATA
    access_cycles = []

    async def watch_apb():
        waited = 0
        while True:
            await RisingEdge(dut.clk)
            if int(dut.apb_psel.value) and int(dut.apb_penable.value):
                waited += 1
                if int(dut.apb_pready.value):
                    access_cycles.append(waited)
                    if int(dut.apb_pslverr.value):
                        assert int(dut.apb_prdata.value) == 0, "APB PRDATA is not zero with PSLVERR"
                    waited = 0

    async def watch_host():
        while True:
            await FallingEdge(dut.clk)
            assert int(dut.host_rready.value) and int(dut.host_bready.value), "host RREADY or BREADY low"
            assert not int(dut.irq.value), "interrupt raised"

    cocotb.start_soon(watch_apb())
    await env.cycles(INIT_CYCLES + 1)
    cocotb.start_soon(watch_host())
    lines = lines_from(0xF000, 8)
    env.fill_random(lines)
    for _ in range(50):
        env.submit(rng.randrange(N_CU), random_store(rng, rng.randrange(N_WARP), rng.choice(lines)))
        env.submit(rng.randrange(N_CU), load(rng.randrange(N_WARP), rng.choice(lines)))
    # ID is read-only, the window base is writable while the window is disabled,
    # the cycle counter is read-only, and 0x004 and 0xFFC hold no register
    await env.apb.write(0x000, rng.getrandbits(32), error_expected=True)
    value = await env.apb.read(0x000, error_expected=False)
    assert int.from_bytes(value, "little") == 0x524C0100, f"ID reads {value}"
    base = rng.getrandbits(32)
    await env.apb.write(0x010, base, error_expected=False)
    value = await env.apb.read(0x010, error_expected=False)
    assert int.from_bytes(value, "little") == base & ~0x7F, f"WIN_BASE_LO reads {value}"
    await env.apb.write(0x100, rng.getrandbits(32), error_expected=True)
    value = await env.apb.read(0x100, error_expected=False)
    assert int.from_bytes(value, "little") != 0, "cycle counter reads zero"
    for address in (0x004, 0xFFC):
        await env.apb.write(address, rng.getrandbits(32), error_expected=True)
        value = await env.apb.read(address, error_expected=True)
        assert int.from_bytes(value, "little") == 0, f"APB read of {address:#x} returned {value}"
    await env.drain()
    assert access_cycles and all(cycles == 1 for cycles in access_cycles), (
        f"APB access cycles {access_cycles}")
    await env.finish()


# Random traffic


async def random_traffic(dut, seed, requests, latency_range, pauses, gaps):
    env = await setup(dut, seed)
    rng = env.rng
    small = lines_from(0x100000 + 64 * seed, 6)
    large = []
    for bank_line in lines_from(0x200000 + 1024 * seed, 4):
        large += [bank_line] + l2_set_mates(bank_line, 23)
    env.fill_random(small + large)
    env.set_axi_pauses(pauses)
    env.set_cu_delays(gaps, gap_max=6, beat_gap_prob=gaps / 3)
    cocotb.start_soon(env.vary_latency(600, *latency_range))

    for _ in range(requests):
        cu = rng.randrange(N_CU)
        warp = rng.randrange(N_WARP)
        line = rng.choice(small) if rng.random() < 0.5 else rng.choice(large)
        pick = rng.random()
        if pick < 0.46:
            scope = rng.choices((Scope.WG, Scope.DEVICE, Scope.SYSTEM), (6, 3, 1))[0]
            req = load(warp, line | rng.randrange(LINE_BYTES), scope=scope, sectors=rng.randint(1, 15))
        elif pick < 0.92:
            req = random_store(rng, warp, line)
            req.scope = rng.choice((Scope.WG, Scope.DEVICE, Scope.SYSTEM))
        elif pick < 0.97:
            req = scoped_request(rng, warp, line) if rng.random() < 0.5 else random_atomic(rng, warp, line)
        else:
            req, halves = rng.choice(malformed_requests(rng, line))
            env.submit(cu, req, expect_err=True, halves=halves)
            continue
        env.submit(cu, req)
    await env.drain()
    await check_loads_of(env, small)
    await env.finish()


@cocotb.test()
async def test_random_seed1(dut):
    await random_traffic(dut, 101, 20000, (0, 40), pauses=0.1, gaps=0.2)


@cocotb.test()
async def test_random_seed2(dut):
    await random_traffic(dut, 102, 20000, (0, 200), pauses=0.3, gaps=0.4)


@cocotb.test()
async def test_random_seed3(dut):
    await random_traffic(dut, 103, 20000, (100, 200), pauses=0.2, gaps=0.0)


# Design-review findings


@cocotb.test()
async def test_dr01_stale_mshr_replay(dut):
    env = await setup(dut, 201, latency=150)
    rng = env.rng
    targets = lines_from(0x300000, 4)
    others = lines_from(0x310000, 64)
    env.fill_random(targets + others)

    for round_index in range(4):
        for cu in range(N_CU):
            target = targets[(cu + round_index) % len(targets)]

            # Eight warps merge on the line, then their own stores make that fetch stale
            for warp in range(8):
                env.submit(cu, load(warp, target))
            for warp in range(8):
                env.submit(cu, random_store(rng, warp, target, style="sparse"))

            # A new load takes a second MSHR for the same line
            env.submit(cu, load(8, target))
            env.submit(cu, load(9, target, sectors=rng.randint(1, 15)))

            # Store acknowledgments crowd the CU port while the fills return
            for index in range(120):
                env.submit(cu, random_store(rng, 10 + index % 38, rng.choice(others), style="sparse"))
            env.submit(cu, load(8, target))
        await env.drain()
    await check_loads_of(env, targets)
    await env.finish()


@cocotb.test()
async def test_dr02_fill_error_not_installed(dut):
    env = await setup(dut, 202, latency=120)
    lines = lines_from(0x320000, 8)
    env.fill_random(lines)

    for round_index in range(2):
        bad = lines[round_index]
        env.read_error_lines.add(bad)
        failing = []
        for cu in range(N_CU):
            for warp in range(8):
                sectors = 0xF if warp < 4 else env.rng.randint(1, 15)
                failing.append(env.submit(cu, load(warp, bad, sectors=sectors), expect_err=True))
        clean = [env.submit(cu, load(20, lines[4 + cu])) for cu in range(N_CU)]
        await env.drain()
        for issue in failing:
            assert issue.response.err, f"CU {issue.cu} warp {issue.req.warp}: failed fetch answered without err"
        assert_no_errors([issue.response for issue in clean], "loads of clean lines")

        # Replays and later hits never return the failed data without err
        env.read_error_lines.clear()
        later = []
        for cu in range(N_CU):
            for warp in range(8):
                later.append(env.submit(cu, load(warp, bad, sectors=env.rng.randint(1, 15))))
        await env.drain()
        assert_no_errors([issue.response for issue in later], "loads after the failed fetch")
    await check_loads_of(env, lines)
    await env.finish()


@cocotb.test()
async def test_dr08_victim_in_use(dut):
    env = await setup(dut, 208, latency=10)
    rng = env.rng
    base = line_of(0x330000)
    resident = [base] + l2_set_mates(base, 15)
    fresh = l2_set_mates(base, 60)[15:]
    env.fill_random(resident + fresh)

    for index, line in enumerate(resident):
        env.submit(index % N_CU, load(index, line, scope=Scope.DEVICE))
    await env.drain()

    # A store hits one way while misses to the same set arrive within a cycle or two
    stored = set()
    for round_index in range(60):
        hit = rng.choice(resident)
        stored.add(hit)
        env.submit(0, random_store(rng, 1 + round_index % 40, hit, style="sparse"))
        for cu in range(1, N_CU):
            line = fresh[(3 * round_index + cu) % len(fresh)]
            env.submit(cu, load(cu, line, scope=Scope.DEVICE))
            env.submit(cu, load(cu + 4, rng.choice(resident), scope=Scope.DEVICE))
        await env.cycles(rng.randint(0, 3))
        if round_index % 3 == 2:
            await env.drain()
    await env.drain()
    await check_loads_of(env, sorted(stored))
    await check_loads_of(env, fresh[:20])
    await env.finish()


@cocotb.test()
async def test_dr11_streaming_misses(dut):
    env = await setup(dut, 211, latency=200)
    lines = lines_from(0x400000, (1 << 20) // LINE_BYTES)
    env.fill_random(lines)
    env.monitor.reset_counters()
    for index, line in enumerate(lines):
        env.submit(index % N_CU, load(index // N_CU % N_WARP, line, scope=Scope.DEVICE))
    await env.drain()

    # Both ports are measured over the same span, from the first R beat on either to the last
    span = max(env.monitor.r_last) - min(env.monitor.r_first) + 1
    figures = []
    for port in range(N_DRAM):
        busy = 100.0 * env.monitor.r_busy[port] / span
        figures.append(busy)
        dut._log.info("DRAM port %d: %d data beats in %d cycles, %.1f%% busy",
                      port, env.monitor.r_busy[port], span, busy)
    worst = min(figures)
    record_figure("Miss streaming, DRAM R data-busy (worse port)", worst, 85, "%")
    await env.finish()
    assert worst >= 85, f"miss streaming: DRAM ports {figures[0]:.1f}% and {figures[1]:.1f}% busy, need 85%"


# Targets


@cocotb.test()
async def test_target_hit_bandwidth(dut):
    env = await setup(dut, 301, latency=50)
    rng = env.rng
    lines = lines_from(0x500000, 1024)
    env.fill_random(lines)

    # Warm-up makes every line resident in the L2
    for index, line in enumerate(lines):
        env.submit(index % N_CU, load(index // N_CU % N_WARP, line, scope=Scope.DEVICE))
    await env.drain()

    window = 20000
    stop = False

    async def feed(cu):
        feeder = random.Random(rng.getrandbits(32))
        while not stop:
            driver = env.cus[cu]
            while len(driver.queue) < 16:
                env.submit(cu, load(feeder.randrange(N_WARP), feeder.choice(lines), scope=Scope.DEVICE))
            await RisingEdge(dut.clk)

    for cu in range(N_CU):
        cocotb.start_soon(feed(cu))
    await env.cycles(500)
    start_bytes = env.load_bytes
    await env.cycles(window)
    delivered = env.load_bytes - start_bytes
    stop = True
    await env.drain()

    figure = 100.0 * delivered / (window * 256)
    dut._log.info("L2 hit bandwidth: %d requested bytes in %d cycles, %.1f%% of 256 B a cycle",
                  delivered, window, figure)
    record_figure("L2 hit bandwidth", figure, 80, "% of 256 B/cycle")
    await env.finish()
    assert figure >= 80, f"L2 hit bandwidth {figure:.1f}% of 256 B a cycle, need 80%"
