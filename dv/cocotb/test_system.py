"""Rillet-L2 system-scope tests: the host window, write-through and generations."""

from collections import Counter

import cocotb
from cocotb.triggers import Event, RisingEdge

from rl_env import (
    INIT_CYCLES,
    REG_SCRUB_STATUS,
    WATCHDOG_CYCLES,
    Env,
    atomic,
    fence,
    line_of,
    load,
    store,
)
from rl_model import atomic_result
from rl_types import BEAT_BYTES, LINE_BYTES, N_BANK, N_CU, N_WARP, SECTOR_BYTES, Aop, Op, Scope, Sem, bank_of

# A 4 GiB window at 512 GiB, the example of the interface specification (Host window registers)
WINDOW_BASE = 0x80_0000_0000
WINDOW_LIMIT = 0x80_FFFF_FF80
WINDOW_LA = WINDOW_BASE >> 7

WORD_BYTES = 4
WORD_MASK = (1 << WORD_BYTES) - 1
FULL_LINE = (1 << LINE_BYTES) - 1
SCOPES = (Scope.WG, Scope.DEVICE, Scope.SYSTEM)
N_GENERATION = 16

# Cycles a poller waits for a value before the test fails
POLL_LIMIT = 20000
ACQUIRE_LIMIT = 3000
AXI_OKAY = 0


# Lines and words


class Lines:
    """Fresh lines of a wanted bank from first_la on, filled with random bytes before first use."""

    def __init__(self, env, first_la, fill):
        self.fill = fill
        self.cursor = {bank: first_la for bank in range(N_BANK)}

    def take(self, bank, count=1):
        lines = []
        la = self.cursor[bank]
        while len(lines) < count:
            if bank_of(line_of(la)) == bank:
                lines.append(line_of(la))
            la += 1
        self.cursor[bank] = la
        self.fill(lines)
        return lines

    def one(self, bank):
        return self.take(bank)[0]


def window_lines(env, first_la=WINDOW_LA):
    return Lines(env, first_la, env.host_fill_random)


def dram_lines(env, first_la):
    return Lines(env, first_la, env.fill_random)


def word_store(warp, addr, value, scope=Scope.WG, sem=Sem.RELAXED):
    line = addr & ~(LINE_BYTES - 1)
    offset = addr - line
    data = bytearray(LINE_BYTES)
    data[offset:offset + WORD_BYTES] = value.to_bytes(WORD_BYTES, "little")
    return store(warp, line, WORD_MASK << offset, data, scope=scope, sem=sem)


def word_load(warp, addr, scope=Scope.WG, sem=Sem.RELAXED):
    line = addr & ~(LINE_BYTES - 1)
    return load(warp, line, scope=scope, sem=sem, sectors=1 << ((addr - line) // SECTOR_BYTES))


def word_of(response, addr):
    offset = addr % LINE_BYTES
    return int.from_bytes(response.line_bytes()[offset:offset + WORD_BYTES], "little")


def versioned(version, length):
    """length bytes of 32-bit words that all hold version."""
    return version.to_bytes(WORD_BYTES, "little") * (length // WORD_BYTES)


def versions_of(data):
    return [int.from_bytes(data[index:index + WORD_BYTES], "little") for index in range(0, len(data), WORD_BYTES)]


async def answer(issue, what):
    response = await issue.wait()
    assert not response.err, f"{what}: error response"
    return response


async def answer_within(env, issue, limit, what):
    """The response, failing after limit cycles. Other traffic can keep the environment's
    watchdog quiet while one request starves."""
    start = env.cycle
    while issue.response is None:
        assert env.cycle - start < limit, f"{what}: unanswered after {limit} cycles"
        await RisingEdge(env.dut.clk)
    return await answer(issue, what)


async def system_setup(dut, seed, host_latency=40, latency=0):
    env = Env(dut, seed)
    await env.start(latency)
    await env.cycles(INIT_CYCLES + 2)
    env.set_host_latency(host_latency)
    await env.program_window(WINDOW_BASE, WINDOW_LIMIT)
    return env


def random_timing(env, pauses=0.05, gaps=0.2, host_latency=(0, 150)):
    env.set_axi_pauses(pauses)
    env.set_cu_delays(gaps, gap_max=6, beat_gap_prob=gaps / 3)
    cocotb.start_soon(env.vary_host_latency(400, *host_latency))


async def system_acquire(env, cu, warp, kind=None, rng=None, addr=None):
    """A system-scope acquire: a fence, or a load-acquire of addr."""
    if kind is None:
        kind = rng.choice(("fence", "fence", "acq_rel")) if addr is None else rng.choice(("fence", "load"))
    if kind == "load":
        req = word_load(warp, addr, Scope.SYSTEM, Sem.ACQUIRE)
    else:
        req = fence(warp, Sem.ACQ_REL if kind == "acq_rel" else Sem.ACQUIRE, Scope.SYSTEM)
    return await answer_within(env, env.submit(cu, req), ACQUIRE_LIMIT, f"cu {cu} warp {warp} system acquire")


class WriteThroughs:
    """Matches every answered window store and atomic to its write-through on the host port,
    checks the strobes and data, that the response came after the write response, and that
    stores of one CU to one line were written through in acceptance order."""

    def __init__(self, env):
        self.env = env
        self.done = []
        self.matched = 0
        env.sb.add_listener(self._answered)

    def _answered(self, cu, cycle, req, response):
        if response.err or req.op not in (Op.STORE, Op.ATOMIC) or not self.env.in_window(req.line()):
            return
        if req.op == Op.STORE:
            if not req.be:
                return
            be = req.be
            data = req.data
        else:
            offset = (req.be & -req.be).bit_length() - 1
            size = 8 if req.asize else 4
            old = int.from_bytes(response.line_bytes()[offset:offset + size], "little")
            operand = int.from_bytes(req.data[offset:offset + size], "little")
            other = offset ^ SECTOR_BYTES
            compare = int.from_bytes(req.data[other:other + size], "little")
            result = atomic_result(req.aop, size, old, operand, compare)
            line_data = bytearray(LINE_BYTES)
            line_data[offset:offset + size] = result.to_bytes(size, "little")
            be = req.be
            data = bytes(line_data)
        issue = self.env.cus[cu].outstanding.get((req.warp, req.tag))
        accept = issue.accept_cycle if issue is not None else None
        self.done.append({"cu": cu, "req": req, "be": be, "data": data, "cycle": cycle, "accept": accept})

    def check(self, complete=True):
        """complete says that no write-through of an abandoned request can be on the port."""
        writes = self.env.host_monitor.writes
        by_key = {}
        for write in writes:
            by_key.setdefault((write["line"], write["strb"]), []).append(write)
        used = set()
        placed = {}
        problems = []
        for item in sorted(self.done, key=lambda entry: entry["cycle"]):
            req = item["req"]
            where = (f"cu {item['cu']} warp {req.warp} tag {req.tag} {'store' if req.op == Op.STORE else 'atomic'} "
                     f"to {req.line():#012x} answered at cycle {item['cycle']}")
            found = None
            for write in by_key.get((req.line(), item["be"]), ()):
                if write["index"] in used:
                    continue
                if all(write["data"][byte] == item["data"][byte] for byte in range(LINE_BYTES)
                       if item["be"] >> byte & 1):
                    found = write
                    break
            if found is None:
                problems.append(f"{where}: no write-through with exactly its bytes")
                continue
            used.add(found["index"])
            placed[id(item)] = found
            if found["b_cycle"] is None or found["b_cycle"] >= item["cycle"]:
                problems.append(f"{where}: write response at cycle {found['b_cycle']}, not before the response")
            elif found["bresp"] != AXI_OKAY:
                problems.append(f"{where}: write response {found['bresp']} without an error response")

        # Stores of one CU to one line in acceptance order, a held store-release excepted
        by_line = {}
        for item in self.done:
            if item["req"].op == Op.STORE and id(item) in placed and item["accept"] is not None:
                by_line.setdefault((item["cu"], item["req"].line()), []).append(item)
        for items in by_line.values():
            items.sort(key=lambda entry: entry["accept"])
            for earlier, later in zip(items, items[1:]):
                if earlier["req"].sem == Sem.RELEASE and earlier["req"].warp != later["req"].warp:
                    continue
                if placed[id(earlier)]["index"] > placed[id(later)]["index"]:
                    problems.append(f"cu {earlier['cu']} line {earlier['req'].line():#012x}: store accepted at "
                                    f"cycle {earlier['accept']} written through after the one accepted at "
                                    f"cycle {later['accept']}")
        if complete:
            extra = [write for write in writes if write["index"] not in used]
            if extra:
                problems.append(f"{len(extra)} write-throughs belong to no answered store or atomic, the first "
                                f"to {extra[0]['line']:#012x} at cycle {extra[0]['cycle']}")
        self.matched = len(used)
        assert not problems, f"{len(problems)} write-through problems: " + "; ".join(problems[:6])


async def check_against_host(env, lines, cu=0, warp=47):
    """Device-scope loads without an acquire read the L2 copies, which must hold what the host
    memory holds once every write-through has finished and the host wrote nothing."""
    for line in lines:
        response = await answer(env.submit(cu, load(warp, line, scope=Scope.DEVICE)), "final load")
        data = response.line_bytes()
        expected = env.host_read(line, LINE_BYTES)
        if data != expected:
            byte = next(index for index in range(LINE_BYTES) if data[index] != expected[index])
            raise AssertionError(f"line {line:#012x}: L2 byte {byte} holds {data[byte]:#04x}, host memory "
                                 f"{expected[byte]:#04x}")


# Message passing at system scope


@cocotb.test()
async def test_system_mp_cu_to_host(dut):
    """A warp stores data, releases, and stores a flag; the host polls the flag in its memory
    and must then find the data."""
    env = await system_setup(dut, 901)
    rng = env.rng
    random_timing(env)
    lines = window_lines(env)
    write_throughs = WriteThroughs(env)
    producers = [(cu, warp) for cu in range(N_CU) for warp in range(6)]
    rounds = 100
    seen = Counter()

    async def produce(cu, warp, data_addr, data_length, flag_addr, done):
        for version in range(1, rounds + 1):
            data = bytearray(LINE_BYTES)
            offset = data_addr % LINE_BYTES
            data[offset:offset + data_length] = versioned(version, data_length)
            be = ((1 << data_length) - 1) << offset
            env.submit(cu, store(warp, data_addr - offset, be, data, scope=rng.choice(SCOPES)))
            how = rng.choice(("st.rel", "fence.rel", "fence.acq_rel"))

            # Every release waits for the older acknowledgments, whatever its scope
            scope = Scope.SYSTEM if rng.random() < 0.6 else rng.choice(SCOPES)
            if how == "st.rel":
                flag = env.submit(cu, word_store(warp, flag_addr, version, scope, Sem.RELEASE))
            else:
                sem = Sem.RELEASE if how == "fence.rel" else Sem.ACQ_REL
                env.submit(cu, fence(warp, sem, scope))
                flag = env.submit(cu, word_store(warp, flag_addr, version, rng.choice(SCOPES)))
            if rng.random() < 0.5:
                await answer(flag, f"cu {cu} warp {warp} flag store")
            await env.cycles(rng.randint(0, 30))
        await answer(flag, f"cu {cu} warp {warp} flag store")
        done.set()

    async def poll(data_addr, data_length, flag_addr, done):
        last = 0
        finished_at = None
        while last < rounds:
            await env.cycles(rng.randint(1, 25))
            version = int.from_bytes(env.host_read(flag_addr, WORD_BYTES), "little")
            assert version >= last, f"host flag {flag_addr:#x} went back from {last} to {version}"
            if version > last:
                data = env.host_read(data_addr, data_length)
                stale = [value for value in versions_of(data) if value < version]
                assert not stale, (f"host saw flag {flag_addr:#x} = {version} at cycle {env.cycle} but data "
                                   f"{data_addr:#x} held version {stale[0]}")
                seen["instances observed"] += 1
                last = version
            if done.is_set():
                finished_at = finished_at or env.cycle
                assert env.cycle - finished_at < POLL_LIMIT, (
                    f"host never saw flag {flag_addr:#x} reach {rounds} (last {last})")

    tasks = []
    for cu, warp in producers:
        layout = rng.choice(("banks", "line"))
        data_line = lines.one(rng.randrange(N_BANK))
        data_offset = rng.randrange(2) * 64
        data_length = rng.choice((4, 32, 64))
        if layout == "line":
            flag_addr = data_line + (data_offset ^ 64)
        else:
            flag_addr = lines.one(rng.randrange(N_BANK)) + rng.randrange(LINE_BYTES // WORD_BYTES) * WORD_BYTES
        env.host_write(flag_addr, bytes(WORD_BYTES))
        env.host_write(data_line + data_offset, bytes(data_length))
        done = Event()
        tasks.append(cocotb.start_soon(produce(cu, warp, data_line + data_offset, data_length, flag_addr, done)))
        tasks.append(cocotb.start_soon(poll(data_line + data_offset, data_length, flag_addr, done)))
    for task in tasks:
        await task
    await env.finish()
    write_throughs.check()
    dut._log.info("%d instances, %d seen by the host, %d write-throughs matched, host bytes checked %d",
                  len(producers) * rounds, seen["instances observed"], write_throughs.matched,
                  env.sb.stats["host_bytes_checked"])


@cocotb.test()
async def test_system_mp_host_to_cu(dut):
    """The host writes data and then a flag; a warp polls the flag with system-scope acquires and
    must then see the data, at any load scope."""
    env = await system_setup(dut, 902)
    rng = env.rng
    random_timing(env)
    lines = window_lines(env)
    rounds = 150
    slots = 16
    seen = Counter()

    async def produce(data_addr, data_length, flag_addr):
        for version in range(1, rounds + 1):
            env.host_write(data_addr, versioned(version, data_length))
            await env.cycles(rng.choice((0, 0, 1, 5)))
            env.host_write(flag_addr, version.to_bytes(WORD_BYTES, "little"))
            await env.cycles(rng.randint(5, 120))

    async def consume(cu, warp, data_addr, data_length, flag_addr):
        last = 0
        start = env.cycle
        while last < rounds:
            if rng.random() < 0.6:
                response = await system_acquire(env, cu, warp, "load", addr=flag_addr)
            else:
                response = await answer(env.submit(cu, word_load(warp, flag_addr, Scope.SYSTEM)), "flag load")
                await system_acquire(env, cu, warp, rng=rng)
            version = word_of(response, flag_addr)
            assert version >= last, f"cu {cu} warp {warp}: flag {flag_addr:#x} went back from {last} to {version}"
            if version > last:
                line = data_addr & ~(LINE_BYTES - 1)
                offset = data_addr - line
                sectors = 0
                for sector in range(offset // SECTOR_BYTES, (offset + data_length - 1) // SECTOR_BYTES + 1):
                    sectors |= 1 << sector
                scope = rng.choice(SCOPES)
                response = await answer(env.submit(cu, load(warp, line, scope=scope, sectors=sectors)),
                                        "data load")
                data = response.line_bytes()[offset:offset + data_length]
                stale = [value for value in versions_of(data) if value < version]
                assert not stale, (f"cu {cu} warp {warp}: flag {flag_addr:#x} = {version} at cycle {env.cycle}, "
                                   f"then a {scope.name} load of {data_addr:#x} returned version {stale[0]}")
                seen["instances observed"] += 1
                seen[f"data loads at {scope.name} scope"] += 1
                last = version
            assert env.cycle - start < POLL_LIMIT * 4, f"cu {cu} warp {warp} never saw flag {flag_addr:#x} reach {rounds}"
            await env.cycles(rng.randint(0, 20))

    tasks = []
    for slot in range(slots):
        data_line = lines.one(rng.randrange(N_BANK))
        data_offset = rng.randrange(2) * 64
        data_length = rng.choice((4, 32, 64))
        if rng.random() < 0.3:
            flag_addr = data_line + (data_offset ^ 64)
        else:
            flag_addr = lines.one(rng.randrange(N_BANK)) + rng.randrange(LINE_BYTES // WORD_BYTES) * WORD_BYTES
        env.host_write(flag_addr, bytes(WORD_BYTES))
        env.host_write(data_line + data_offset, bytes(data_length))
        cu = slot % N_CU
        warp = slot // N_CU
        tasks.append(cocotb.start_soon(produce(data_line + data_offset, data_length, flag_addr)))
        tasks.append(cocotb.start_soon(consume(cu, warp, data_line + data_offset, data_length, flag_addr)))
    for task in tasks:
        await task
    await env.finish()
    dut._log.info("%d host instances, observations %s", slots * rounds, dict(seen))


# Write-through


@cocotb.test()
async def test_system_write_through_order(dut):
    """Window stores of every CU to a few shared lines: each is written through once with exactly
    its bytes, after which it is acknowledged, one CU's stores to one line in acceptance order, and
    the host ends with what the L2 holds. The host watches counters that one warp each
    increments and must never see them go back."""
    env = await system_setup(dut, 903)
    rng = env.rng
    random_timing(env)
    lines = window_lines(env)
    write_throughs = WriteThroughs(env)
    shared = [line for bank in range(N_BANK) for line in lines.take(bank, 2)]
    counters = [(cu, lines.one(rng.randrange(N_BANK)) + 4 * rng.randrange(32)) for cu in range(N_CU)]
    for _, addr in counters:
        env.host_write(addr, bytes(WORD_BYTES))
    stop = Event()
    seen = Counter()

    async def count(cu, addr):
        for value in range(1, 400):
            env.submit(cu, word_store(40 + cu, addr, value, rng.choice(SCOPES)))
            await env.cycles(rng.randint(0, 4))
        seen["counters done"] += 1
        if seen["counters done"] == len(counters):
            stop.set()

    async def watch(addr):
        last = 0
        while not stop.is_set():
            value = int.from_bytes(env.host_read(addr, WORD_BYTES), "little")
            assert value >= last, f"host saw counter {addr:#x} go back from {last} to {value}"
            seen["counter steps"] += value != last
            last = value
            await RisingEdge(dut.clk)

    async def scatter(cu):
        for _ in range(300):
            line = rng.choice(shared)
            be = rng.getrandbits(LINE_BYTES) & rng.getrandbits(LINE_BYTES)
            sem = Sem.RELEASE if rng.random() < 0.1 else Sem.RELAXED
            env.submit(cu, store(rng.randrange(32), line, be, rng.randbytes(LINE_BYTES), sectors=0xF,
                                 scope=rng.choice(SCOPES), sem=sem))
            if rng.random() < 0.2:
                env.submit(cu, load(rng.randrange(32), line, scope=rng.choice(SCOPES), sectors=rng.randint(1, 15)))
            await env.cycles(rng.randint(0, 8))

    tasks = [cocotb.start_soon(count(cu, addr)) for cu, addr in counters]
    tasks += [cocotb.start_soon(watch(addr)) for _, addr in counters]
    tasks += [cocotb.start_soon(scatter(cu)) for cu in range(N_CU)]
    for task in tasks:
        await task
    await env.drain()
    await check_against_host(env, shared + [line & ~(LINE_BYTES - 1) for _, line in counters])
    await env.finish()
    write_throughs.check()
    dut._log.info("%d write-throughs matched, counter steps seen by the host %d", write_throughs.matched,
                  seen["counter steps"])


@cocotb.test()
async def test_system_ack_after_write_response(dut):
    """With the host's write responses held, no window store or atomic, and no release behind
    them, may answer. Once they flow, each answers after its own write response."""
    env = await system_setup(dut, 904, host_latency=20)
    rng = env.rng
    lines = window_lines(env)
    write_throughs = WriteThroughs(env)
    targets = [line for bank in range(N_BANK) for line in lines.take(bank, 2)]
    dram = dram_lines(env, 0x30000)
    dram_pool = [line for bank in range(N_BANK) for line in dram.take(bank, 2)]

    for episode in range(6):
        env.hold_host_write_responses(True)
        issues = []
        for cu in range(N_CU):
            for index in range(4):
                line = rng.choice(targets)
                be = rng.getrandbits(LINE_BYTES) | 1
                issues.append(env.submit(cu, store(index, line, be, rng.randbytes(LINE_BYTES), sectors=0xF,
                                                   scope=rng.choice(SCOPES))))
            issues.append(env.submit(cu, atomic(8, rng.choice(targets), 4 * rng.randrange(32), Aop.ADD, 1)))
        releases = [env.submit(cu, fence(0, Sem.RELEASE, rng.choice(SCOPES))) for cu in range(N_CU)]
        dram_loads = [env.submit(cu, load(20, rng.choice(dram_pool), scope=Scope.DEVICE)) for cu in range(N_CU)]

        # Hold until the write-throughs waiting for a response stop growing
        waiting = 0
        steady = 0
        start = env.cycle
        while not (waiting and steady >= 150) and env.cycle - start < 2000:
            await RisingEdge(dut.clk)
            now = len([write for write in env.host_monitor.writes if write["b_cycle"] is None])
            steady = steady + 1 if now == waiting else 0
            waiting = now
        assert waiting, f"episode {episode}: no write-through reached the host in 2,000 cycles"
        await env.cycles(rng.randint(50, 300))
        answered = [issue for issue in issues + releases if issue.response is not None]
        assert not answered, (f"episode {episode}: {len(answered)} window stores, atomics or releases answered "
                              f"while the host held every write response ({waiting} write-throughs waiting)")
        env.hold_host_write_responses(False)
        for issue in issues + releases + dram_loads:
            await answer(issue, "request after the hold")
    await env.finish()
    write_throughs.check()


# Stores of one warp in flight

# One-beat window stores of one tile that wait while the host holds its write responses, at the
# product's sizes. In each bank they fill the write-through entries (8), three of the four
# payload entries and the input FIFO (2), then the crossbar's output register (1) and the queue
# of the tile and bank (4). Three stores that replay for a write-through entry keep P0 busy, and
# while the picked one waits for its slots P0 takes no new store, so the fourth payload entry
# stays free (L2 bank pipeline note, Slots and response beats). In the tile they fill the
# crossbar request queue (4), P1 (1) and the checker's queue (3), which lies in front of the
# acknowledgment counter.
HELD_PER_BANK = 8 + 3 + 2 + 1 + 4
HELD_IN_TILE = 4 + 1 + 3
HELD_REACHED = N_BANK * HELD_PER_BANK + HELD_IN_TILE

# The most stores of one warp that a tile can count and not yet have acknowledged (scope engine
# note, Store acknowledgments and epochs), plus the checker's queue
COUNTED_MAX = 108
CHECKER_DEPTH = 3
HELD_STORES = 120
HELD_QUIET = 200


@cocotb.test()
async def test_system_one_warp_stores_held(dut):
    """One warp sends one-beat window stores to all four banks while the host holds its write
    responses, until every queue and entry on their way is full, and then a release. None may
    answer while held, the warp must have as many stores outstanding as those queues and entries
    hold, and the release must answer after the last of them."""
    env = await system_setup(dut, 905, host_latency=0)
    rng = env.rng

    # The host model stops taking writes once two write responses wait. A host that takes every
    # write lets all eight write-through entries of a bank fill.
    env.host.write_if.b_channel.queue_occupancy_limit = -1
    lines = window_lines(env)
    write_throughs = WriteThroughs(env)
    targets = [lines.take(bank, 4) for bank in range(N_BANK)]
    answered_at = {}

    def answered(cu, cycle, req, response):
        answered_at[(cu, req.warp, req.tag)] = cycle

    env.sb.add_listener(answered)
    episodes = [
        (0, 5, "fence.rel", Scope.DEVICE),
        (1, 47, "st.rel", Scope.SYSTEM),
        (3, 0, "fence.acq_rel", Scope.WG),
    ]
    for cu, warp, how, scope in episodes:
        what = f"cu {cu} warp {warp} {how}"
        answered_at.clear()
        env.hold_host_write_responses(True)
        stores = []
        for index in range(HELD_STORES):
            bank = index % N_BANK
            line = targets[bank][index // N_BANK % len(targets[bank])]
            offset = WORD_BYTES * rng.randrange(BEAT_BYTES // WORD_BYTES)
            stores.append(env.submit(cu, word_store(warp, line + offset, rng.getrandbits(32),
                                                    scope=rng.choice(SCOPES))))
        if how == "st.rel":
            release = env.submit(cu, word_store(warp, targets[0][0], rng.getrandbits(32), scope, Sem.RELEASE))
        else:
            release = env.submit(cu, fence(warp, Sem.RELEASE if how == "fence.rel" else Sem.ACQ_REL, scope))

        # Hold until the port has taken nothing for a while
        start = env.cycle
        peak = 0
        quiet = 0
        accepted = env.accepted
        while quiet < HELD_QUIET:
            await RisingEdge(dut.clk)
            assert env.cycle - start < 3000, f"{what}: the port kept taking stores for 3,000 cycles"
            held = sum(1 for issue in stores if issue.accept_cycle is not None and issue.response is None)
            peak = max(peak, held)
            quiet = quiet + 1 if env.accepted == accepted else 0
            accepted = env.accepted
        early = [issue for issue in stores + [release] if issue.response is not None]
        assert not early, (f"{what}: {len(early)} stores or the release answered while the host held every "
                           "write response")
        assert peak >= HELD_REACHED, f"{what}: at most {peak} stores outstanding, expected {HELD_REACHED}"
        assert peak <= COUNTED_MAX + CHECKER_DEPTH, (
            f"{what}: {peak} stores outstanding, more than the {COUNTED_MAX} the tile can count and the "
            f"{CHECKER_DEPTH} in front of its counter")
        dut._log.info("%s: %d stores outstanding while the write responses were held", what, peak)

        env.hold_host_write_responses(False)
        for issue in stores:
            await answer(issue, f"{what}: store")
        await answer(release, f"{what}: release")
        last = max(answered_at[(cu, warp, issue.req.tag)] for issue in stores)
        done = answered_at[(cu, warp, release.req.tag)]
        assert done > last, f"{what}: release answered at cycle {done}, the last older store at cycle {last}"
    await env.finish()
    write_throughs.check()


# Generations


async def window_load(env, cu, warp, line, sectors=0xF, scope=Scope.DEVICE):
    issue = env.submit(cu, load(warp, line, scope=scope, sectors=sectors))
    try:
        response = await answer_within(env, issue, ACQUIRE_LIMIT, f"cu {cu} warp {warp} load of {line:#012x}")
    except AssertionError as error:
        fetches = [(read["cycle"], read["done"]) for read in env.host_monitor.reads_of(line)]
        raise AssertionError(f"{error} (accepted at cycle {issue.accept_cycle}, host fetches of the line issued "
                             f"and finished at {fetches})") from None
    return response.line_bytes()


def compare_sectors(data, expected, sectors, what):
    for sector in range(4):
        if not sectors >> sector & 1:
            continue
        for byte in range(sector * SECTOR_BYTES, (sector + 1) * SECTOR_BYTES):
            assert data[byte] == expected[byte], (f"{what}: byte {byte} read {data[byte]:#04x}, host memory holds "
                                                  f"{expected[byte]:#04x}")


@cocotb.test()
async def test_dr09_generation_refetch(dut):
    """A window line cached at one generation, one byte changed by the host, then a system acquire:
    the following loads must see the new byte and nothing of the old copy, whatever sectors the
    old copy and the refetch cover."""
    env = await system_setup(dut, 909, host_latency=30)
    rng = env.rng
    lines = window_lines(env)
    pool = [line for bank in range(N_BANK) for line in lines.take(bank, 3)]
    advanced = 0
    for round_index in range(120):
        line = rng.choice(pool)
        cu = rng.randrange(N_CU)
        warp = rng.randrange(N_WARP)

        # Cache some sectors of the line in the L2, and maybe in the L1
        cached = rng.randint(1, 15)
        await window_load(env, rng.randrange(N_CU), 46, line, cached, rng.choice(SCOPES))
        if rng.random() < 0.5:
            await window_load(env, cu, (warp + 1) % N_WARP, line, rng.randint(1, 15), Scope.WG)

        # The host changes one byte, in a cached sector or not
        byte = rng.randrange(LINE_BYTES)
        old = env.host_read(line + byte, 1, check=False)[0]
        env.host_write(line + byte, bytes([old ^ (1 + rng.randrange(255))]))

        before = await env.generation()
        await system_acquire(env, cu, warp, rng=rng)
        after = await env.generation()
        advanced += (after - before) % N_GENERATION != 0
        assert after != before, f"round {round_index}: GENERATION stayed {before} over a system acquire"

        # Refetch in pieces, so that a fill merging into old bytes would show
        expected = env.host_read(line, LINE_BYTES)
        first = rng.randint(1, 15)
        for sectors in (first, 0xF & ~first, 0xF):
            if sectors:
                data = await window_load(env, cu, warp, line, sectors, rng.choice(SCOPES))
                compare_sectors(data, expected, sectors, f"round {round_index} line {line:#012x} sectors {sectors:#x}")
    await env.finish()
    dut._log.info("120 rounds, %d generation advances seen", advanced)


@cocotb.test()
async def test_dr07_scrub_priority(dut):
    """Warps spin on a CAS-acquire lock in one bank, so its pipeline is never idle, while other
    warps perform system acquires, one after another, past three turns of the generation counter."""
    env = await system_setup(dut, 907, host_latency=20)
    rng = env.rng
    bank = rng.randrange(N_BANK)
    dram = dram_lines(env, 0x40000)
    lock_line = dram.one(bank)
    env.memory.write(lock_line, bytes(LINE_BYTES))
    window = window_lines(env)
    cached = window.take(bank, 8) + [line for other in range(N_BANK) for line in window.take(other, 2)]
    stop = Event()
    holders = Counter()
    inside = []
    dut._log.info("lock word %#012x in bank %d", lock_line, bank)

    # Every attempt stores its own nonce, so the old values of the hot word stay distinct
    # enough for the model's chain check
    nonces = iter(range(1, 1 << 32))

    async def spin(cu, warp):
        while not stop.is_set():
            nonce = next(nonces)
            cas = atomic(warp, lock_line, 0, Aop.CAS, nonce, compare=0, sem=Sem.ACQUIRE)
            response = await answer(env.submit(cu, cas), f"cu {cu} warp {warp} lock CAS")
            if int.from_bytes(response.line_bytes()[0:4], "little") != 0:
                continue
            assert not inside, f"cu {cu} warp {warp} took the lock held by {inside[0]}"
            inside.append((cu, warp))
            holders[cu] += 1
            await env.cycles(rng.randint(0, 10))
            inside.pop()
            unlock = atomic(warp, lock_line, 0, Aop.XCHG, 0, sem=Sem.RELEASE)
            response = await answer(env.submit(cu, unlock), f"cu {cu} warp {warp} unlock")
            held = int.from_bytes(response.line_bytes()[0:4], "little")
            assert held == nonce, f"cu {cu} warp {warp}: unlock found {held:#x}, not its own {nonce:#x}"

    spinners = [cocotb.start_soon(spin(cu, warp)) for cu in range(N_CU - 1) for warp in range(40)]
    await env.cycles(200)
    acquires = 0
    generations = []
    for index in range(3 * N_GENERATION + 2):
        # Window lines of the busy bank are cached under every generation, so the sweeps have work
        await window_load(env, N_CU - 1, 1, rng.choice(cached), rng.randint(1, 15))
        await system_acquire(env, N_CU - 1, 2 * (index % 3), rng=rng)
        acquires += 1
        generations.append(await env.generation())
    stop.set()
    for task in spinners:
        await task
    await env.finish()
    steps = [(after - before) % N_GENERATION for before, after in zip(generations, generations[1:])]
    dut._log.info("%d system acquires, generations %s, lock taken %s times per CU", acquires, generations,
                  dict(holders))
    assert all(step == 1 for step in steps), f"generation steps {steps}"
    assert sum(holders.values()) > 0, "no warp ever took the lock"


@cocotb.test()
async def test_system_acquire_refill_race(dut):
    """A system acquire races workgroup refills of a window line by other warps of its CU. After
    the acquire, the acquiring warp must not find the host's old value in its L1."""
    env = await system_setup(dut, 910, host_latency=30)
    rng = env.rng
    lines = window_lines(env)
    pool = [line for bank in range(N_BANK) for line in lines.take(bank, 2)]
    refills_seen = Counter()
    for round_index in range(150):
        line = rng.choice(pool)
        cu = rng.randrange(N_CU)
        sectors = rng.randint(1, 15)

        # The L2 holds the line under the current generation, then the host changes it
        await window_load(env, (cu + 1) % N_CU, 45, line, 0xF, Scope.DEVICE)
        old = env.host_read(line, LINE_BYTES, check=False)
        env.host_write(line, bytes(value ^ 0xFF for value in old))
        expected = env.host_read(line, LINE_BYTES)

        # Other warps of the CU refill the L1 around the acquire
        refills = [env.submit(cu, load(8 + index, line, scope=Scope.WG, sectors=sectors)) for index in range(4)]
        await env.cycles(rng.randint(0, 12))
        acquire = cocotb.start_soon(system_acquire(env, cu, 0, rng=rng))
        for index in range(4, 20):
            refills.append(env.submit(cu, load(8 + index, line, scope=Scope.WG, sectors=sectors)))
            await env.cycles(rng.randint(0, 4))
        await acquire
        data = await window_load(env, cu, 0, line, sectors, Scope.WG)
        compare_sectors(data, expected, sectors, f"round {round_index} line {line:#012x}")
        first = (sectors & -sectors).bit_length() - 1
        span = slice(first * SECTOR_BYTES, (first + 1) * SECTOR_BYTES)
        for issue in refills:
            response = await answer(issue, "refill")
            returned = response.line_bytes()[span]
            refills_seen["old" if returned == old[span] else "new" if returned == expected[span] else "mixed"] += 1
    await env.finish()
    dut._log.info("150 rounds, refills of other warps by value: %s", dict(refills_seen))


@cocotb.test()
async def test_generation_wrap_late_fill(dut):
    """A host fetch allocated under generation g is held back while system acquires turn the
    counter all the way round, and the bank of its line is kept busy. The advance back to g must
    wait for the fill and a sweep after it, and the line must then miss."""
    env = await system_setup(dut, 911, host_latency=10, latency=20)
    rng = env.rng
    window = window_lines(env)
    dram = dram_lines(env, 0x50000)
    for round_index in range(3):
        bank = rng.randrange(N_BANK)
        line = window.one(bank)
        busy_lines = dram.take(bank, 24)
        stop = Event()

        async def keep_busy(cu):
            while not stop.is_set():
                if len(env.cus[cu].queue) > 8:
                    await RisingEdge(dut.clk)
                    continue
                line_choice = rng.choice(busy_lines)
                if rng.random() < 0.3:
                    env.submit(cu, store(30 + rng.randrange(8), line_choice, rng.getrandbits(LINE_BYTES),
                                         rng.randbytes(LINE_BYTES), sectors=0xF))
                else:
                    env.submit(cu, load(30 + rng.randrange(8), line_choice, scope=Scope.DEVICE))
                await env.cycles(rng.randint(0, 1))
            await env.drain()

        busy = [cocotb.start_soon(keep_busy(cu)) for cu in (2, 3)]
        start_generation = await env.generation()

        # The late fill: its fetch is issued under the current generation and held
        env.hold_host_reads(True)
        env.watchdog = None
        fetches = len(env.host_monitor.reads_of(line))
        late = env.submit(0, load(1, line, scope=Scope.DEVICE))
        start = env.cycle
        while len(env.host_monitor.reads_of(line)) == fetches:
            assert env.cycle - start < 2000, f"round {round_index}: no host fetch of {line:#012x}"
            await RisingEdge(dut.clk)

        # Fifteen advances bring the counter to just below its value
        for step in range(N_GENERATION - 1):
            await system_acquire(env, 1, 0, "fence")
        generation = await env.generation()
        assert generation == (start_generation - 1) % N_GENERATION, (
            f"round {round_index}: GENERATION {generation} after 15 advances from {start_generation}")

        # The next advance needs the value the held fetch was allocated under
        wrap = env.submit(1, fence(0, Sem.ACQUIRE, Scope.SYSTEM))
        await env.cycles(300)
        assert wrap.response is None, f"round {round_index}: the advance back to {start_generation} did not wait"
        status = await env.read_register(REG_SCRUB_STATUS)
        assert status >> 8 & 1, f"round {round_index}: SCRUB_STATUS {status:#x} shows no waiting advance"

        # Let the fill return, then change the line in host memory
        env.hold_host_reads(False)
        await answer(late, "late load")
        new = bytes(rng.getrandbits(8) for _ in range(LINE_BYTES))
        env.host_write(line, new)
        await answer(wrap, "wrapping acquire")
        env.watchdog = WATCHDOG_CYCLES
        generation = await env.generation()
        assert generation == start_generation, f"round {round_index}: GENERATION {generation} after the wrap"

        # The late line carries the current value again, so it must be gone
        fetches = len(env.host_monitor.reads_of(line))
        data = await window_load(env, 2, 5, line)
        assert len(env.host_monitor.reads_of(line)) > fetches, (
            f"round {round_index}: line {line:#012x} filled under generation {start_generation} hit after the wrap")
        compare_sectors(data, new, 0xF, f"round {round_index} line {line:#012x} after the wrap")
        stop.set()
        for task in busy:
            await task
    await env.finish()


# Reset


@cocotb.test()
async def test_system_reset_mid_traffic(dut):
    """Reset with window fetches, write-throughs and system acquires in flight, requests waiting in
    the first cycle after reset, then window traffic again."""
    env = await system_setup(dut, 912, host_latency=80)
    rng = env.rng
    window = window_lines(env)
    lines = [line for bank in range(N_BANK) for line in window.take(bank, 3)]
    dram = dram_lines(env, 0x60000)
    dram_pool = [line for bank in range(N_BANK) for line in dram.take(bank, 2)]

    for episode in range(3):
        for _ in range(60):
            cu = rng.randrange(N_CU)
            warp = rng.randrange(40)
            line = rng.choice(lines)
            pick = rng.random()
            if pick < 0.4:
                env.submit(cu, store(warp, line, rng.getrandbits(LINE_BYTES), rng.randbytes(LINE_BYTES), sectors=0xF,
                                     scope=rng.choice(SCOPES)))
            elif pick < 0.8:
                env.submit(cu, load(warp, line, scope=rng.choice(SCOPES), sectors=rng.randint(1, 15)))
            elif pick < 0.9:
                env.submit(cu, atomic(warp, line, 4 * rng.randrange(32), Aop.ADD, rng.getrandbits(32)))
            else:
                env.submit(cu, fence(warp, Sem.ACQUIRE, Scope.SYSTEM))
        if episode == 1:
            env.hold_host_write_responses(True)
        await env.cycles(rng.randint(60, 200))
        outstanding = env.host_monitor.open_writes() + sum(len(reads) for reads in env.host_monitor.read_open.values())
        dut._log.info("episode %d: reset with %d host transfers open", episode, outstanding)
        await env.reset_assert()
        env.hold_host_write_responses(False)

        # Requests wait in the first cycle after reset; the window is disabled by reset
        first = [env.submit(cu, store(1, dram_pool[cu], FULL_LINE, rng.randbytes(LINE_BYTES))) for cu in range(N_CU)]
        following = [env.submit(cu, load(2, dram_pool[cu])) for cu in range(N_CU)]
        await env.reset_release(6)
        await RisingEdge(dut.clk)
        assert dut.cu_req_valid.value.to_unsigned() == (1 << N_CU) - 1, "requests not valid in the first cycle"
        for issue in first + following:
            await answer(issue, "request after reset")
        assert await env.generation() == 0, "GENERATION is not 0 after reset"

        # The window again, with traffic that checks what the host memory kept
        await env.program_window(WINDOW_BASE, WINDOW_LIMIT)
        for line in lines:
            env.submit(rng.randrange(N_CU), load(44, line, scope=Scope.SYSTEM))
            env.submit(rng.randrange(N_CU), store(45, line, rng.getrandbits(LINE_BYTES), rng.randbytes(LINE_BYTES),
                                                  sectors=0xF))
        await env.drain()
        for line in lines:
            await system_acquire(env, 3, 46, "fence")
            data = await window_load(env, 3, 46, line)
            compare_sectors(data, env.host_read(line, LINE_BYTES), 0xF, f"episode {episode} line {line:#012x}")
    await env.finish()
    env.check_reset_faults()
    assert not env.host_monitor.faults, env.host_monitor.faults[0]
