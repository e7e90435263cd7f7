"""Rillet-L2 top-level atomics tests."""

import random
import struct
from collections import Counter, defaultdict

import cocotb
from cocotb.triggers import RisingEdge

from rl_env import SCOPE_ENGINE_BUILT, Env, atomic, line_of, load, store
from rl_model import atomic_result, atomic_word
from rl_types import LINE_BYTES, N_CU, N_WARP, SECTOR_BYTES, Aop, Scope, Sem, bank_of
from test_top import l2_set_mates, lines_from, record_figure

SECTOR_MASK = (1 << SECTOR_BYTES) - 1
INT_OPS = (Aop.ADD, Aop.SMIN, Aop.SMAX, Aop.UMIN, Aop.UMAX, Aop.AND, Aop.OR, Aop.XOR, Aop.XCHG)
SCOPES = (Scope.WG, Scope.DEVICE, Scope.SYSTEM)

# APB offsets of the counter block
CNT_ATOMICS = 0x148
ERR_STATUS = 0x030
ERR_CAUSE = 0x034
ERR_ADDR_LO = 0x038
CAUSE_MALFORMED = 1

HOT_TARGET = 0.9
HOT_ATOMICS = 5000
HOT_WARMUP = 1000

# A counter may trail the responses by the atomics in flight between the bank and the CU ports
HOT_IN_FLIGHT = 64

# Exponent ranges of the FP operand classes
FP32_EXPONENTS = {"tiny": (1, 3), "small": (100, 135), "wide": (100, 160)}
FP16_EXPONENTS = {"tiny": (1, 2), "small": (10, 18), "wide": (1, 21)}


# Set-up


async def cycle_limit(env, cycles):
    await env.cycles(cycles)
    raise AssertionError(f"test still running after its budget of {cycles} cycles")


async def setup(dut, seed, latency=0, budget=200_000):
    env = Env(dut, seed)
    # These tests expect the integrated atomic unit, whatever the module flag says
    env.sb.atomics_built = True
    await env.start(latency)
    cocotb.start_soon(cycle_limit(env, budget))
    return env


def lock_semantics():
    """Semantics of the lock pair, relaxed while non-relaxed accesses still fail."""
    if SCOPE_ENGINE_BUILT:
        return Sem.ACQUIRE, Sem.RELEASE
    return Sem.RELAXED, Sem.RELAXED


# Words and responses


def word_of(response, offset, size):
    return int.from_bytes(response.line_bytes()[offset:offset + size], "little")


def describe(issue):
    req = issue.req
    offset, size = atomic_word(req)
    return (f"cu {issue.cu} warp {req.warp} tag {req.tag} aop {int(req.aop)} "
            f"{8 * size}-bit word {req.line() + offset:#x}")


def old_value(issue):
    """Old value an atomic returned; it must have succeeded."""
    response = issue.response
    assert response is not None, f"{describe(issue)}: no response"
    assert not response.err, f"{describe(issue)}: error response"
    offset, size = atomic_word(issue.req)
    return word_of(response, offset, size)


def result_of(issue, old):
    req = issue.req
    offset, size = atomic_word(req)
    operand = int.from_bytes(req.data[offset:offset + size], "little")
    compare_at = offset ^ SECTOR_BYTES
    compare = int.from_bytes(req.data[compare_at:compare_at + size], "little")
    return atomic_result(req.aop, size, old, operand, compare)


def step_of(issue):
    old = old_value(issue)
    return old, result_of(issue, old)


def word_store(warp, line, offset, size, value):
    data = bytearray(LINE_BYTES)
    data[offset:offset + size] = value.to_bytes(size, "little")
    return store(warp, line, ((1 << size) - 1) << offset, data)


async def read_word(env, cu, line, offset, size, warp=None):
    """Device-scope load of the word's sector; the scoreboard checks it as well."""
    warp = env.rng.randrange(N_WARP) if warp is None else warp
    response = await env.run(cu, load(warp, line, scope=Scope.DEVICE, sectors=1 << (offset // SECTOR_BYTES)))
    assert not response.err, f"load of word {line + offset:#x}: error response"
    return word_of(response, offset, size)


async def read_line(env, cu, line):
    response = await env.run(cu, load(env.rng.randrange(N_WARP), line, scope=Scope.DEVICE))
    assert not response.err, f"load of line {line:#x}: error response"
    return response.line_bytes()


def set_word(env, line, offset, size, value):
    """Initial DRAM value of a word, set before the line is first touched."""
    env.memory.write(line + offset, value.to_bytes(size, "little"))


def serial_order(start, steps, what):
    """Order in which the atomics (old, new) form one serial chain from start.

    Every old value must be the initial value or the result of exactly one other atomic, so a
    value may be read as often as it was produced. The chain is then a trail through the
    values that uses every atomic once."""
    olds = Counter(old for old, _ in steps)
    news = Counter(new for _, new in steps)
    ends = []
    for value in set(olds) | set(news) | {start}:
        surplus = olds[value] - news[value] - (value == start)
        if surplus > 0:
            raise AssertionError(f"{what}: old value {value:#x} returned to {olds[value]} atomics but "
                                 f"produced {news[value] + (value == start)} times (lost update)")
        if surplus < 0:
            ends.extend([value] * -surplus)
    if len(ends) > 1:
        shown = ", ".join(f"{value:#x}" for value in ends[:6])
        raise AssertionError(f"{what}: {len(ends)} results are never read by a later atomic ({shown})")

    outgoing = defaultdict(list)
    for index, (old, _) in enumerate(steps):
        outgoing[old].append(index)
    for indices in outgoing.values():
        indices.reverse()
    stack = [(start, None)]
    order = []
    while stack:
        value, index = stack[-1]
        if outgoing[value]:
            taken = outgoing[value].pop()
            stack.append((steps[taken][1], taken))
        else:
            stack.pop()
            if index is not None:
                order.append(index)
    order.reverse()
    if len(order) != len(steps):
        raise AssertionError(f"{what}: {len(steps) - len(order)} of {len(steps)} atomics form a cycle that "
                             f"never reads the initial value {start:#x}")
    return order


def chain_end(start, steps, order):
    return steps[order[-1]][1] if order else start


def switches(issues, order):
    """How often the serial order moves from one CU to another."""
    cus = [issues[index].cu for index in order]
    return sum(1 for left, right in zip(cus, cus[1:]) if left != right)


# FP operands


def f32(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def f16(value):
    return struct.unpack("<H", struct.pack("<e", value))[0]


def fp32_operand(rng, kind):
    sign = rng.getrandbits(1) << 31
    if kind == "zero":
        return sign
    if kind == "subnormal":
        return sign | rng.randint(1, (1 << 23) - 1)
    if kind == "cancel":
        return f32(rng.choice((-1, 1)) * rng.randint(1, 64) * 2.0 ** -10)
    low, high = FP32_EXPONENTS[kind]
    return sign | rng.randint(low, high) << 23 | rng.getrandbits(23)


def fp16_operand(rng, kind):
    sign = rng.getrandbits(1) << 15
    if kind == "zero":
        return sign
    if kind == "subnormal":
        return sign | rng.randint(1, (1 << 10) - 1)
    if kind == "cancel":
        return f16(rng.choice((-1, 1)) * rng.randint(1, 32) * 2.0 ** -8)
    low, high = FP16_EXPONENTS[kind]
    return sign | rng.randint(low, high) << 10 | rng.getrandbits(10)


def fp32_subnormal(value):
    return value & 0x7F800000 == 0 and value & 0x7FFFFF != 0


def fp16_subnormal(value):
    return value & 0x7C00 == 0 and value & 0x3FF != 0


# Operand mixes of the FP chain phases: start class, operand classes and weights
FP_PHASES = (
    ("subnormal", "subnormal", {"subnormal": 6, "tiny": 3, "zero": 1}),
    ("normal", "small", {"small": 6, "subnormal": 2, "tiny": 1, "zero": 1}),
    ("cancel", "zero", {"cancel": 9, "zero": 1}),
    ("wide", "wide", {"wide": 5, "small": 2, "subnormal": 2, "zero": 1}),
)


async def fp_chain(dut, seed, aop):
    env = await setup(dut, seed, latency=100)
    rng = env.rng
    lines = lines_from(0x10000 + 16 * seed, len(FP_PHASES))
    env.fill_random(lines)
    if aop == Aop.FADD32:
        operand, subnormal = fp32_operand, fp32_subnormal

        def draw(kind):
            return operand(rng, kind)

        def subnormals(value):
            return int(subnormal(value))
    else:

        def draw(kind):
            return fp16_operand(rng, kind) | fp16_operand(rng, kind) << 16

        def subnormals(value):
            return int(fp16_subnormal(value & 0xFFFF)) + int(fp16_subnormal(value >> 16))

    subnormal_results = {}
    for phase, (name, start_kind, weights) in enumerate(FP_PHASES):
        line = lines[phase]
        offset = 4 * rng.randrange(LINE_BYTES // 4)
        start = draw(start_kind)
        set_word(env, line, offset, 4, start)

        # The first phase meets a cold line at long latency, later ones run with CU gaps
        if phase == 0:
            env.set_cu_delays(0.0)
        else:
            env.set_latency(rng.randint(0, 40))
            env.set_cu_delays(0.3 * (phase % 2), gap_max=4)
        kinds = list(weights)
        issues = []
        for cu in range(N_CU):
            for index in range(48):
                kind = rng.choices(kinds, [weights[k] for k in kinds])[0]
                req = atomic(index, line, offset, aop, draw(kind), scope=rng.choice(SCOPES))
                issues.append(env.submit(cu, req))
        await env.drain()

        what = f"{name} chain on {line + offset:#x}"
        steps = [step_of(issue) for issue in issues]
        order = serial_order(start, steps, what)
        final = chain_end(start, steps, order)
        value = await read_word(env, rng.randrange(N_CU), line, offset, 4)
        assert value == final, f"{what}: memory holds {value:#010x}, the last result is {final:#010x}"
        subnormal_results[name] = sum(subnormals(new) for _, new in steps)
        dut._log.info("%s: %d atomics, %d distinct results, %d subnormal results, %d CU switches, final %#010x",
                      what, len(steps), len({new for _, new in steps}), subnormal_results[name],
                      switches(issues, order), final)

    assert subnormal_results["subnormal"], "subnormal phase produced no subnormal result"
    await env.finish()


@cocotb.test()
async def test_atomic_fp32_chain(dut):
    await fp_chain(dut, 401, Aop.FADD32)


@cocotb.test()
async def test_atomic_fp16x2_chain(dut):
    await fp_chain(dut, 402, Aop.FADD16X2)


# Integer atomics


def int_operand(rng, aop, size):
    bits = 8 * size
    if aop == Aop.AND:
        return rng.getrandbits(bits) | rng.getrandbits(bits) | rng.getrandbits(bits)
    if aop == Aop.OR:
        return rng.getrandbits(bits) & rng.getrandbits(bits) & rng.getrandbits(bits)
    if aop in (Aop.SMIN, Aop.SMAX) and rng.random() < 0.5:
        return rng.randint(-1000, 1000) & ((1 << bits) - 1)
    return rng.getrandbits(bits)


# Word offsets of the integer test, several to a sector and in both halves
INT32_OFFSETS = (0, 4, 12, 36, 44, 68, 76, 104, 124)
INT64_OFFSETS = (0, 8, 40, 56, 64, 80, 96, 112, 120)


@cocotb.test()
async def test_atomic_int_serial(dut):
    env = await setup(dut, 403, latency=80)
    rng = env.rng
    line32, line64, mixed_line = lines_from(0x20000, 3)
    env.fill_random([line32, line64, mixed_line])

    # One operation per word, and two words that take every operation
    words = []
    for aop, offset in zip(INT_OPS, INT32_OFFSETS):
        words.append((line32, offset, 4, (aop,)))
    for aop, offset in zip(INT_OPS, INT64_OFFSETS):
        words.append((line64, offset, 8, (aop,)))
    words.append((mixed_line, 20, 4, INT_OPS))
    words.append((mixed_line, 88, 8, INT_OPS))

    starts = {}
    for line, offset, size, _ in words:
        starts[(line, offset)] = int.from_bytes(env.read_line(line)[offset:offset + size], "little")

    for round_index in range(2):
        # Cold lines at long latency first, then resident lines with CU gaps
        if round_index:
            env.set_latency(10)
            env.set_cu_delays(0.3, gap_max=4)
        plan = {cu: [] for cu in range(N_CU)}
        for word in words:
            line, offset, size, ops = word
            for cu in range(N_CU):
                for _ in range(8):
                    aop = rng.choice(ops)
                    plan[cu].append((word, aop, int_operand(rng, aop, size)))
        issues = defaultdict(list)
        for cu, entries in plan.items():
            rng.shuffle(entries)
            for index, (word, aop, operand) in enumerate(entries):
                line, offset, size, _ = word
                req = atomic(index % N_WARP, line, offset, aop, operand, asize=int(size == 8),
                             scope=rng.choice(SCOPES))
                issues[(line, offset)].append(env.submit(cu, req))
        await env.drain()

        for line, offset, size, ops in words:
            key = (line, offset)
            start = starts[key]
            word_issues = issues[key]
            what = f"{8 * size}-bit word {line + offset:#x} ({'mixed' if len(ops) > 1 else ops[0].name})"
            steps = [step_of(issue) for issue in word_issues]
            order = serial_order(start, steps, what)
            final = chain_end(start, steps, order)
            if len(ops) == 1 and ops[0] != Aop.XCHG:
                # These operations commute, so the final value does not depend on the order
                expected = start
                for issue in word_issues:
                    expected = result_of(issue, expected)
                assert final == expected, f"{what}: chain ends at {final:#x}, the operands give {expected:#x}"
            value = await read_word(env, rng.randrange(N_CU), line, offset, size)
            assert value == final, f"{what}: memory holds {value:#x}, the last result is {final:#x}"
            starts[key] = final
        dut._log.info("round %d: %d atomics on %d words", round_index,
                      sum(len(entries) for entries in issues.values()), len(words))
    await env.finish()


# CAS


def cas(warp, line, offset, new, compare, asize=0, noise=None, sem=Sem.RELAXED, scope=Scope.DEVICE):
    """CAS whose unused request bytes can carry noise, so that a compare value taken from the
    wrong lanes shows."""
    req = atomic(warp, line, offset, Aop.CAS, new, asize=asize, compare=compare, sem=sem, scope=scope)
    if noise is None:
        return req
    size = 8 if asize else 4
    compare_at = offset ^ SECTOR_BYTES
    data = bytearray(noise)
    data[offset:offset + size] = req.data[offset:offset + size]
    data[compare_at:compare_at + size] = req.data[compare_at:compare_at + size]
    req.data = bytes(data)
    return req


@cocotb.test()
async def test_atomic_cas(dut):
    env = await setup(dut, 404, latency=30)
    rng = env.rng
    directed, counter_line, lock_line, data_line = lines_from(0x30000, 4)
    env.fill_random([directed, counter_line, lock_line, data_line])
    image = bytearray(env.read_line(directed))

    # Success and failure on every sector, both sizes
    for sector in range(4):
        for asize in (0, 1):
            size = 8 if asize else 4
            offset = SECTOR_BYTES * sector + size * rng.randrange(SECTOR_BYTES // size)
            cu = rng.randrange(N_CU)
            current = int.from_bytes(image[offset:offset + size], "little")
            where = f"{8 * size}-bit CAS at {directed + offset:#x}"
            noise = rng.randbytes(LINE_BYTES)
            decoy = (offset ^ SECTOR_BYTES) ^ size
            cases = [
                ("compare differs", current ^ 1 << rng.randrange(8 * size), rng.getrandbits(8 * size), False),
                ("compare in the wrong lanes", current ^ 0x80, rng.getrandbits(8 * size), False),
                ("compare matches", current, rng.getrandbits(8 * size), True),
                ("compare holds the old value", current, rng.getrandbits(8 * size), False),
            ]
            if size == 8:
                cases.insert(1, ("upper half differs", None, rng.getrandbits(64), False))
            for label, compare, new, succeeds in cases:
                if compare is None:
                    compare = current ^ 1 << (32 + rng.randrange(32))
                if label == "compare in the wrong lanes":
                    noise = bytearray(noise)
                    noise[decoy:decoy + size] = current.to_bytes(size, "little")
                req = cas(rng.randrange(N_WARP), directed, offset, new, compare, asize=asize, noise=noise)
                issue = env.submit(cu, req)
                await issue.wait()
                old = old_value(issue)
                assert old == current, f"{where} ({label}): returned {old:#x}, memory held {current:#x}"
                if succeeds:
                    current = new
                    image[offset:offset + size] = new.to_bytes(size, "little")
            value = await read_word(env, (cu + 1) % N_CU, directed, offset, size)
            assert value == current, f"{where}: memory holds {value:#x} after the CAS sequence, expected {current:#x}"

    # Lock-free counters: every CU increments by CAS until it has succeeded ten times
    for asize, offset in ((0, 4), (1, 104)):
        size = 8 if asize else 4
        mask = (1 << (8 * size)) - 1
        start = int.from_bytes(env.read_line(counter_line)[offset:offset + size], "little")
        winners = []

        async def increment(cu):
            guess = rng.getrandbits(8 * size)
            wins = 0
            tries = 0
            while wins < 10:
                tries += 1
                assert tries < 400, f"CU {cu}: CAS counter made no progress"
                issue = env.submit(cu, cas(cu, counter_line, offset, (guess + 1) & mask, guess, asize=asize))
                await issue.wait()
                old = old_value(issue)
                if old == guess:
                    wins += 1
                    winners.append(old)
                    guess = (old + 1) & mask
                else:
                    guess = old

        tasks = [cocotb.start_soon(increment(cu)) for cu in range(N_CU)]
        for task in tasks:
            await task
        expected = sorted((start + index) & mask for index in range(4 * 10))
        assert sorted(winners) == expected, f"{8 * size}-bit CAS counter: successful CAS returned {sorted(winners)}"
        value = await read_word(env, 0, counter_line, offset, size)
        assert value == (start + 40) & mask, f"{8 * size}-bit CAS counter ends at {value:#x}"

    # Spin lock: CAS 0 to 1, a counter and a signature under the lock, exchange 1 to 0
    lock_offset, signature_offset, count_offset = 36, 80, 12
    acquire, release = lock_semantics()
    set_word(env, lock_line, lock_offset, 4, 0)
    count_start = int.from_bytes(env.read_line(data_line)[count_offset:count_offset + 4], "little")
    signature_start = int.from_bytes(env.read_line(lock_line)[signature_offset:signature_offset + 4], "little")
    sections = []

    async def worker(cu):
        warp = 40 + cu
        gap = random.Random(rng.getrandbits(32))
        for turn in range(6):
            attempts = 0
            while True:
                attempts += 1
                assert attempts < 2000, f"CU {cu}: lock never acquired"
                issue = env.submit(cu, cas(warp, lock_line, lock_offset, 1, 0, sem=acquire))
                await issue.wait()
                if old_value(issue) == 0:
                    break
                await env.cycles(gap.randint(0, 6))
            enter = env.cycle
            count = await read_word(env, cu, data_line, count_offset, 4, warp=warp)
            signature = await read_word(env, cu, lock_line, signature_offset, 4, warp=warp)
            mine = 0x5100 | cu << 4 | turn
            stores = [env.submit(cu, word_store(warp, data_line, count_offset, 4, (count + 1) & 0xFFFFFFFF)),
                      env.submit(cu, word_store(warp, lock_line, signature_offset, 4, mine))]
            for done in stores:
                assert not (await done.wait()).err, f"CU {cu}: store under the lock failed"
            issue = env.submit(cu, atomic(warp, lock_line, lock_offset, Aop.XCHG, 0, sem=release))
            await issue.wait()
            held = old_value(issue)
            assert held == 1, f"CU {cu}: releasing exchange returned {held}, the lock was not held"
            sections.append((enter, issue.accept_cycle, cu, count, signature, mine))
            await env.cycles(gap.randint(0, 4))

    tasks = [cocotb.start_soon(worker(cu)) for cu in range(N_CU)]
    for task in tasks:
        await task

    sections.sort()
    previous_signature = signature_start
    for index, (enter, leave, cu, count, signature, mine) in enumerate(sections):
        if index:
            before = sections[index - 1]
            assert before[1] <= enter, (f"CU {cu} entered at cycle {enter} while CU {before[2]} held the lock "
                                       f"until cycle {before[1]}")
        assert count == (count_start + index) & 0xFFFFFFFF, (
            f"critical section {index} (CU {cu}) read counter {count:#x}, expected {count_start + index:#x}")
        assert signature == previous_signature, (
            f"critical section {index} (CU {cu}) read signature {signature:#x}, expected {previous_signature:#x}")
        previous_signature = mine
    value = await read_word(env, 0, data_line, count_offset, 4)
    assert value == (count_start + len(sections)) & 0xFFFFFFFF, f"counter under the lock ends at {value:#x}"
    dut._log.info("spin lock: %d critical sections, semantics %s/%s", len(sections), acquire.name, release.name)
    await env.finish()


# Partial sectors


class Image:
    """Expected line bytes for traffic whose order the test fixes."""

    def __init__(self, env, lines):
        self.lines = {line: bytearray(env.read_line(line)) for line in lines}

    def word(self, line, offset, size):
        return int.from_bytes(self.lines[line][offset:offset + size], "little")

    def store(self, req):
        data = self.lines[req.line()]
        for byte in range(LINE_BYTES):
            if req.be >> byte & 1:
                data[byte] = req.data[byte]

    def set(self, line, offset, size, value):
        self.lines[line][offset:offset + size] = value.to_bytes(size, "little")

    def atomic(self, issue):
        """Check an atomic whose old value the test knows, and apply its result."""
        req = issue.req
        offset, size = atomic_word(req)
        expected = self.word(req.line(), offset, size)
        old = old_value(issue)
        assert old == expected, f"{describe(issue)}: returned {old:#x}, expected {expected:#x}"
        self.set(req.line(), offset, size, result_of(issue, old))


def partial_mask(rng, sector, keep=0, avoid=0):
    """Sparse byte mask inside one sector that leaves at least one byte of the sector out."""
    while True:
        bits = (rng.getrandbits(SECTOR_BYTES) & rng.getrandbits(SECTOR_BYTES) | keep) & ~avoid & SECTOR_MASK
        if bits and bits != SECTOR_MASK:
            return bits << (SECTOR_BYTES * sector)


def random_atomic_op(rng, asize):
    ops = [Aop.ADD, Aop.XOR, Aop.SMAX, Aop.XCHG, Aop.CAS]
    if not asize:
        ops += [Aop.FADD32, Aop.FADD16X2]
    return rng.choice(ops)


async def evict_lines(env, lines, first=0, count=32):
    """Load fresh lines of each line's L2 set until it has been replaced, then wait for every
    write-back of the lines to be answered."""
    for line in lines:
        mates = l2_set_mates(line, first + count)[first:]
        env.fill_random(mates)
        for index, mate in enumerate(mates):
            env.submit(index % N_CU, load(index % N_WARP, mate, scope=Scope.DEVICE))
            if index % 8 == 7:
                await env.drain()
    await env.drain()
    for _ in range(2000):
        writes = [entry for line in lines for entry in env.monitor.writes_of(line)]
        if all(entry["resp"] is not None for entry in writes):
            break
        await RisingEdge(env.dut.clk)
    await env.cycles(50)


def sector_read_between(env, line, sector, first, last):
    """A DRAM read of the sector issued within cycles first to last."""
    for read in env.monitor.reads_of(line):
        begin = (read["addr"] - line) // SECTOR_BYTES
        if begin <= sector <= begin + read["len"] and first <= read["cycle"] <= last:
            return True
    return False


@cocotb.test()
async def test_atomic_partial_sector(dut):
    env = await setup(dut, 405, latency=120)
    rng = env.rng
    cases = ("invalid", "covered", "uncovered", "torn", "same_cu", "other_sectors", "store_then_load",
             "two_atomics")
    lines = lines_from(0x40000, 2 * len(cases))
    env.fill_random(lines)
    image = Image(env, lines)
    fetch_checks = []

    for index, line in enumerate(lines):
        case = cases[index % len(cases)]
        asize = index // len(cases)
        size = 8 if asize else 4
        sector = rng.randrange(4)
        offset = SECTOR_BYTES * sector + size * rng.randrange(SECTOR_BYTES // size)
        lane = offset % SECTOR_BYTES
        word_mask = ((1 << size) - 1) << lane
        aop = random_atomic_op(rng, asize)
        cu, other = rng.sample(range(N_CU), 2)
        first = env.cycle

        def make(op=None, word=None, warp=None):
            op = aop if op is None else op
            at = offset if word is None else word
            compare = image.word(line, at, size) if rng.random() < 0.5 else rng.getrandbits(8 * size)
            return atomic(rng.randrange(N_WARP) if warp is None else warp, line, at, op,
                          rng.getrandbits(8 * size), asize=asize, compare=compare)

        def partial_store(keep=0, avoid=0):
            be = partial_mask(rng, sector, keep, avoid)
            req = store(rng.randrange(N_WARP), line, be, rng.randbytes(LINE_BYTES))
            image.store(req)
            return req

        if case == "covered":
            await env.run(other, partial_store(keep=word_mask))
        elif case == "uncovered":
            await env.run(other, partial_store(avoid=word_mask))
        elif case == "torn":
            chosen = rng.sample(range(size), rng.randint(1, size - 1))
            part = sum(1 << (lane + byte) for byte in chosen)
            await env.run(other, partial_store(keep=part, avoid=word_mask & ~part))
        elif case == "other_sectors":
            await env.run(other, load(1, line, scope=Scope.DEVICE, sectors=0xF & ~(1 << sector)))
        elif case == "store_then_load":
            await env.run(other, partial_store())
            await env.run(other, load(2, line, scope=Scope.DEVICE, sectors=0xF & ~(1 << sector)))

        if case == "same_cu":
            # Accepted in this order on one CU, so the atomic must see the store
            held = env.submit(cu, partial_store(keep=word_mask if rng.random() < 0.5 else 0))
            issue = env.submit(cu, make())
            await held.wait()
            await issue.wait()
            image.atomic(issue)
        elif case == "two_atomics":
            await env.run(other, partial_store())
            near = lane ^ size
            pair = [env.submit(cu, make(op=Aop.ADD, warp=3)), env.submit(other, make(op=Aop.ADD, warp=4)),
                    env.submit((cu + 2) % N_CU, make(word=offset - lane + near, warp=5))]
            for issue in pair:
                await issue.wait()

            # The two adds to one word commute: one saw the other's result
            base = image.word(line, offset, size)
            mask = (1 << (8 * size)) - 1
            first_add, second_add = (int.from_bytes(issue.req.data[offset:offset + size], "little")
                                     for issue in pair[:2])
            olds = sorted((old_value(pair[0]), old_value(pair[1])))
            allowed = (sorted((base, (base + first_add) & mask)), sorted((base, (base + second_add) & mask)))
            assert olds in allowed, f"two adds at {line + offset:#x}: old values {olds}, started from {base:#x}"
            image.set(line, offset, size, (base + first_add + second_add) & mask)
            image.atomic(pair[2])
        else:
            issue = env.submit(cu, make())
            await issue.wait()
            image.atomic(issue)
        fetch_checks.append((line, sector, first, env.cycle, case))

    for line, sector, first, last, case in fetch_checks:
        assert sector_read_between(env, line, sector, first, last), (
            f"{case}: atomic to line {line:#x} sector {sector} answered without a DRAM read of the sector")

    # Stored bytes kept and results in place, in the L2 and after write-back
    for line in lines:
        data = await read_line(env, rng.randrange(N_CU), line)
        assert data == image.lines[line], f"line {line:#x} reads {data.hex()}, expected {image.lines[line].hex()}"
    await evict_lines(env, lines)
    for line in lines:
        assert env.read_line(line) == image.lines[line], f"line {line:#x}: DRAM differs after write-back"
    await env.finish()


@cocotb.test()
async def test_atomic_cas_dirty_partial_evict(dut):
    env = await setup(dut, 406, latency=40, budget=400_000)
    rng = env.rng
    offsets = list(range(-3, 17))
    targets = lines_from(0x50000, len(offsets))
    env.fill_random(targets)
    image = Image(env, targets)
    history = {line: [set(image.lines[line][byte:byte + 1]) for byte in range(LINE_BYTES)] for line in targets}
    written = dict.fromkeys(targets, 0)
    met = []

    def record(line, req):
        image.store(req)
        written[line] |= req.be
        for byte in range(LINE_BYTES):
            if req.be >> byte & 1:
                history[line][byte].add(req.data[byte])

    for target, delay in zip(targets, offsets):
        sector = rng.randrange(4)
        offset = SECTOR_BYTES * sector + 4 * rng.randrange(SECTOR_BYTES // 4)
        lane = offset % SECTOR_BYTES

        # Dirty partial sector, then the rest of the set. The fills go one at a time, so the
        # line stays the oldest way and the next miss takes it.
        first = store(1, target, partial_mask(rng, sector), rng.randbytes(LINE_BYTES))
        record(target, first)
        await env.run(0, first)
        mates = l2_set_mates(target, 17)
        env.fill_random(mates)
        for index, mate in enumerate(mates[:15]):
            await env.run(1 + index % 3, load(index, mate, scope=Scope.DEVICE))

        # The last miss takes a victim as the CAS arrives; a store of another CU lands in the same sector
        expected = image.word(target, offset, 4)
        new = rng.getrandbits(32)
        other = partial_mask(rng, sector, avoid=0xF << lane)
        racing = store(2, target, other, rng.randbytes(LINE_BYTES))
        miss = load(20, mates[15], scope=Scope.DEVICE)
        request = cas(5, target, offset, new, expected)
        if delay >= 0:
            env.submit(1, miss)
            await env.cycles(delay)
            issue = env.submit(0, request)
        else:
            issue = env.submit(0, request)
            await env.cycles(-delay)
            env.submit(1, miss)
        env.submit(2, racing)
        await env.drain()

        old = old_value(issue)
        assert old == expected, (f"CAS at {target + offset:#x} (delay {delay}): returned {old:#x}, "
                                 f"expected {expected:#x}")
        image.set(target, offset, 4, new)
        written[target] |= 0xF << offset
        for byte in range(4):
            history[target][offset + byte].add(new >> (8 * byte) & 0xFF)
        record(target, racing)
        response_cycle = env.cycle
        for entry in env.monitor.writes_of(target):
            if issue.accept_cycle - 10 <= entry["cycle"] <= response_cycle:
                met.append(delay)
                break

    dut._log.info("write-back of the line while its CAS was in flight for delays %s", met)
    assert met, "no round evicted the line while its CAS was in flight"

    for target in targets:
        data = await read_line(env, rng.randrange(N_CU), target)
        assert data == image.lines[target], f"line {target:#x} reads {data.hex()}, expected {image.lines[target].hex()}"
    await evict_lines(env, targets, first=17)

    for target in targets:
        sectors = 0
        for sector in range(4):
            if written[target] >> (SECTOR_BYTES * sector) & SECTOR_MASK:
                sectors |= SECTOR_MASK << (SECTOR_BYTES * sector)
        strobed = 0
        for entry in env.monitor.writes_of(target):
            strobes = 0
            for beat, strb in enumerate(entry["strb"]):
                strobes |= strb << (SECTOR_BYTES * beat)
            data = b"".join(word.to_bytes(SECTOR_BYTES, "little") for word in entry["data"])
            assert not strobes & ~sectors, (f"write-back of {target:#x} at cycle {entry['cycle']}: strobes "
                                            f"{strobes & ~sectors:#x} in sectors that were never written")
            for byte in range(LINE_BYTES):
                if strobes >> byte & 1:
                    assert data[byte] in history[target][byte], (
                        f"write-back of {target:#x} at cycle {entry['cycle']}: byte {byte} carries "
                        f"{data[byte]:#04x}, which it never held")
            strobed |= strobes
        assert not written[target] & ~strobed, (
            f"line {target:#x}: dirty bytes {written[target] & ~strobed:#x} never written back")
        assert env.read_line(target) == image.lines[target], f"line {target:#x}: DRAM differs after write-back"
    await env.finish()


# Malformed atomics


def malformed_atomics(rng, line):
    """Atomics that break the one-word rule, each with the halves to drive."""
    cases = []

    def make(offset, aop=Aop.ADD, asize=0, be=None, sectors=None, halves=None):
        req = atomic(rng.randrange(N_WARP), line, offset, aop, rng.getrandbits(32) | 1, asize=asize)
        if be is not None:
            req.be = be
        if sectors is not None:
            req.sectors = sectors
        cases.append((req, halves))

    make(8, be=0xF << 10)
    make(4, be=0xF << 6)
    make(8, asize=1, be=0xFF << 4)
    make(64, asize=1, be=0xF << 64)
    make(64, be=0xFF << 64)
    make(96, be=0x7 << 96)
    make(16, be=0xF << 16 | 0xF << 24)
    make(16, be=0xB << 16)
    make(40, be=0xF << 40, sectors=0x1)
    make(8, sectors=0x3)
    make(8, sectors=0)
    make(8, be=0, halves=[0])
    make(72, halves=[0])
    make(28, be=0xFF << 28, asize=1)
    make(16, aop=Aop.FADD32, asize=1)
    make(80, aop=Aop.FADD16X2, asize=1)
    make(120, aop=Aop.FADD32, asize=1, be=0xF << 120)
    for aop in (12, 13, 14, 15):
        make(48, aop=aop)
    return cases


@cocotb.test()
async def test_atomic_malformed(dut):
    env = await setup(dut, 407, latency=20)
    rng = env.rng
    shared, untouched = lines_from(0x60000, 2)
    env.fill_random([shared, untouched])

    status = int.from_bytes(await env.apb.read(ERR_STATUS), "little")
    assert status == 0, f"ERR_STATUS reads {status:#x} before any error"

    # The first one alone, so the error capture is known
    first, _ = malformed_atomics(rng, untouched)[0]
    lone = env.submit(0, first, expect_err=True)
    await lone.wait()
    await env.cycles(4)
    status = int.from_bytes(await env.apb.read(ERR_STATUS), "little")
    cause = int.from_bytes(await env.apb.read(ERR_CAUSE), "little")
    address = int.from_bytes(await env.apb.read(ERR_ADDR_LO), "little")
    assert status == 1 << CAUSE_MALFORMED and cause == CAUSE_MALFORMED, (
        f"malformed atomic logged ERR_STATUS {status:#x}, ERR_CAUSE {cause}")
    assert address == untouched & 0xFFFFFFFF, f"ERR_ADDR_LO {address:#x}, request address {untouched:#x}"

    # Malformed atomics among valid ones on the same words
    issues = []
    for round_index in range(3):
        for target in (shared, untouched):
            for req, halves in malformed_atomics(rng, target):
                issues.append(env.submit(rng.randrange(N_CU), req, expect_err=True, halves=halves))
                if target == shared and rng.random() < 0.5:
                    offset = 4 * rng.randrange(LINE_BYTES // 4)
                    env.submit(rng.randrange(N_CU), atomic(rng.randrange(N_WARP), shared, offset, Aop.ADD,
                                                           rng.getrandbits(32)))
        await env.drain()
    for issue in [lone] + issues:
        response = issue.response
        assert response.err and len(response.beats) == 1, (
            f"malformed atomic aop {issue.req.aop} be {issue.req.be:#x} sectors {issue.req.sectors:#x}: "
            f"response {response}")

    # No effect: the line only malformed atomics named was never fetched or written
    assert not env.monitor.reads_of(untouched), f"line {untouched:#x} was fetched for malformed atomics"
    for line in (shared, untouched):
        await read_line(env, rng.randrange(N_CU), line)
    assert await read_line(env, 0, untouched) == env.read_line(untouched), "malformed atomics changed the line"
    await env.finish()


# Forwarding and mixed words


@cocotb.test()
async def test_dr05_atomic_forwarding(dut):
    env = await setup(dut, 205, latency=20)
    rng = env.rng
    lines = lines_from(0x70000, 4)
    env.fill_random(lines)

    # A1, a store of another CU, then A2 once the store is acknowledged
    for round_index in range(48):
        line = lines[round_index % 2]
        sector = rng.randrange(4)
        base = SECTOR_BYTES * sector
        word = 4 * rng.randrange(8)
        other = 4 * rng.choice([index for index in range(8) if 4 * index != word])
        aop = rng.choice((Aop.ADD, Aop.FADD32, Aop.XOR))
        first = env.submit(0, atomic(1, line, base + word, aop, rng.getrandbits(32)))
        await env.cycles(round_index % 4)
        covered = 0xF << other | (0xF << word if rng.random() < 0.5 else 0)
        stored = store(2, line, partial_mask(rng, sector, keep=covered), rng.randbytes(LINE_BYTES))
        await env.run(1, stored)
        target = rng.choice((word, other))
        second = env.submit(2, atomic(3, line, base + target, Aop.ADD, rng.getrandbits(32)))
        await second.wait()
        await first.wait()
        old = old_value(second)
        if target == other:
            expected = int.from_bytes(stored.data[base + other:base + other + 4], "little")
            assert old == expected, (f"round {round_index}: A2 at {line + base + other:#x} returned {old:#x}, "
                                     f"the acknowledged store wrote {expected:#x}")
        old_value(first)

    # A stream of atomics on one word while stores and checking atomics hit the rest of the sector
    line = lines[2]
    base = SECTOR_BYTES * 1
    hot, checked = 8, 20
    stop = False

    async def stream(cu, aop):
        while not stop:
            while len(env.cus[cu].queue) < 8:
                env.submit(cu, atomic(rng.randrange(N_WARP), line, base + hot, aop, rng.getrandbits(32)))
            await RisingEdge(dut.clk)

    streams = [cocotb.start_soon(stream(0, Aop.ADD)), cocotb.start_soon(stream(3, Aop.XOR))]
    for round_index in range(60):
        covered = 0xF << checked | (0xF << hot if round_index % 5 == 0 else 0)
        stored = store(4, line, partial_mask(rng, 1, keep=covered), rng.randbytes(LINE_BYTES))
        await env.run(1, stored)
        issue = env.submit(2, atomic(5, line, base + checked, Aop.FADD32 if round_index % 2 else Aop.ADD,
                                     rng.getrandbits(32)))
        await issue.wait()
        expected = int.from_bytes(stored.data[base + checked:base + checked + 4], "little")
        old = old_value(issue)
        assert old == expected, (f"hot round {round_index}: atomic at {line + base + checked:#x} returned "
                                 f"{old:#x}, the acknowledged store wrote {expected:#x}")
    stop = True
    for task in streams:
        await task
    await env.drain()
    for line in lines:
        await read_line(env, rng.randrange(N_CU), line)
    await env.finish()


# Word patterns of one sector: (word index in 4-byte units, size)
MIXED_PATTERNS = (
    ((0, 4), (1, 4), (0, 4)),
    ((0, 4), (0, 8)),
    ((1, 4), (0, 8)),
    ((0, 8), (1, 4)),
    ((0, 4), (1, 4), (0, 8)),
    ((0, 4), (0, 4), (0, 4), (1, 4), (1, 4), (0, 4)),
    ((2, 8), (4, 4), (5, 4), (4, 8), (4, 4)),
)


@cocotb.test()
async def test_atomic_mixed_words(dut):
    env = await setup(dut, 408, latency=30)
    rng = env.rng
    single = lines_from(0x80000, 8)
    spread = lines_from(0x80100, 4)
    env.fill_random(single + spread)
    image = Image(env, single)
    consecutive = 0

    def pattern_requests(line, sector, pattern):
        requests = []
        for word, size in pattern:
            offset = SECTOR_BYTES * sector + 4 * word
            asize = int(size == 8)
            requests.append(atomic(rng.randrange(N_WARP), line, offset, random_atomic_op(rng, asize),
                                   rng.getrandbits(8 * size), asize=asize, compare=rng.getrandbits(8 * size)))
        return requests

    # One CU, back to back: acceptance order fixes every result
    for round_index in range(56):
        line = single[round_index % len(single)]
        sector = rng.randrange(4)
        pattern = MIXED_PATTERNS[round_index % len(MIXED_PATTERNS)]
        requests = pattern_requests(line, sector, pattern)

        # Half of the CAS compare the value they will find, worked out ahead on a copy
        ahead = bytearray(image.lines[line])
        for req in requests:
            offset, size = atomic_word(req)
            old = int.from_bytes(ahead[offset:offset + size], "little")
            if req.aop == Aop.CAS and rng.random() < 0.5:
                compare_at = offset ^ SECTOR_BYTES
                data = bytearray(req.data)
                data[compare_at:compare_at + size] = old.to_bytes(size, "little")
                req.data = bytes(data)
            operand = int.from_bytes(req.data[offset:offset + size], "little")
            compare = int.from_bytes(req.data[offset ^ SECTOR_BYTES:(offset ^ SECTOR_BYTES) + size], "little")
            ahead[offset:offset + size] = atomic_result(req.aop, size, old, operand, compare).to_bytes(size, "little")
        cu = rng.randrange(N_CU)
        env.set_cu_delays(0.0 if round_index % 4 else 0.5, gap_max=2)
        issues = [env.submit(cu, req) for req in requests]
        for issue in issues:
            await issue.wait()
        cycles = [issue.accept_cycle for issue in issues]
        if all(later == earlier + 1 for earlier, later in zip(cycles, cycles[1:])):
            consecutive += 1

        for issue in issues:
            image.atomic(issue)
    dut._log.info("%d of 56 single-CU patterns accepted on consecutive cycles", consecutive)
    assert consecutive >= 20, f"only {consecutive} patterns were accepted on consecutive cycles"

    # The same patterns spread over the CUs in one cycle: the scoreboard judges the order
    env.set_cu_delays(0.0)
    for round_index in range(56):
        line = spread[round_index % len(spread)]
        pattern = MIXED_PATTERNS[round_index % len(MIXED_PATTERNS)]
        requests = pattern_requests(line, rng.randrange(4), pattern)
        for index, req in enumerate(requests):
            env.submit(index % N_CU, req)
        if round_index % 4 == 3:
            await env.drain()
    await env.drain()

    for line in single:
        data = await read_line(env, rng.randrange(N_CU), line)
        assert data == image.lines[line], f"line {line:#x} reads {data.hex()}, expected {image.lines[line].hex()}"
    for line in spread:
        await read_line(env, rng.randrange(N_CU), line)
    await env.finish()


# Target


async def read_counter(env, offset):
    """Low word first, then the high word from its shadow."""
    low = int.from_bytes(await env.apb.read(offset), "little")
    high = int.from_bytes(await env.apb.read(offset + 4), "little")
    return high << 32 | low


@cocotb.test()
async def test_target_hot_atomics(dut):
    env = await setup(dut, 302, latency=50, budget=80_000)
    rng = env.rng
    line = line_of(0x90000)
    offset = 44
    bank = bank_of(line)
    counter = CNT_ATOMICS + 8 * bank
    env.fill_random([line])
    set_word(env, line, offset, 4, 0)
    env.set_cu_delays(0.0)

    answered = []

    def count(cu, cycle, req, response):
        if req.aop == Aop.FADD32 and not response.err:
            answered.append(cycle)

    env.sb.add_listener(count)
    before = await read_counter(env, counter)
    assert before == 0, f"ATOMICS {bank} reads {before} before any atomic"

    stop = False
    issues = []

    async def feed(cu):
        feeder = random.Random(rng.getrandbits(32))
        warp = 0
        while not stop:
            while len(env.cus[cu].queue) < 16:
                warp = (warp + 1) % N_WARP
                operand = f32(float(feeder.randint(1, 255)))
                issues.append(env.submit(cu, atomic(warp, line, offset, Aop.FADD32, operand)))
            await RisingEdge(dut.clk)

    for cu in range(N_CU):
        cocotb.start_soon(feed(cu))
    await env.cycles(HOT_WARMUP)
    start_cycle = env.cycle
    start_answered = len(answered)
    start_count = await read_counter(env, counter)
    while len(answered) - start_answered < HOT_ATOMICS and env.cycle - start_cycle < 8 * HOT_ATOMICS:
        await RisingEdge(dut.clk)
    end_cycle = env.cycle
    end_answered = len(answered)
    end_count = await read_counter(env, counter)
    stop = True
    await env.drain()
    total = await read_counter(env, counter)

    cycles = end_cycle - start_cycle
    performed = end_count - start_count
    responded = end_answered - start_answered
    figure = performed / cycles
    verdict = "PASS" if figure >= HOT_TARGET else "MISS"
    dut._log.info("hot-address FP32 atomics at bank %d: %d performed (%d answered) in %d cycles, "
                  "%.3f atomics per cycle (requirement at least %.1f) %s",
                  bank, performed, responded, cycles, figure, HOT_TARGET, verdict)
    record_figure("Hot-address FP32 atomics at one bank", figure, HOT_TARGET, "atomics/cycle")

    assert total - before == len(answered), (f"ATOMICS {bank} counted {total - before} atomics, "
                                             f"{len(answered)} were answered")
    assert abs(performed - responded) <= HOT_IN_FLIGHT, (
        f"ATOMICS {bank} rose by {performed} while {responded} atomics were answered in the same cycles")
    steps = [step_of(issue) for issue in issues]
    order = serial_order(0, steps, f"hot word {line + offset:#x}")
    value = await read_word(env, 0, line, offset, 4)
    assert value == chain_end(0, steps, order), f"hot word holds {value:#x} after {len(steps)} atomics"
    await env.finish()
    assert responded >= HOT_ATOMICS, f"only {responded} atomics answered in {cycles} cycles"
    assert figure >= HOT_TARGET, f"hot-address atomics {figure:.3f} per cycle, need {HOT_TARGET}"
