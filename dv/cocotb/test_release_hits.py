"""Rillet-L2 top-level tests of L1 hits across parked releases."""

import random
from collections import Counter

import cocotb
from cocotb.triggers import RisingEdge

from rl_env import INIT_CYCLES, Env, atomic, line_of, load, store
from rl_types import LINE_BYTES, N_CU, SECTOR_BYTES, Aop, Op, Scope, Sem

WINDOW_BASE = 0x80_0000_0000
WINDOW_LIMIT = 0x80_0000_FF80
FULL_LINE = (1 << LINE_BYTES) - 1
SCOPES = (Scope.WG, Scope.DEVICE, Scope.SYSTEM)

# A load that went to the L2 passes at least the tile's P0 and P1, two crossbar
# cycles each way, the bank's P0 to P4, the tile's fill register and the CU port
# register, so its last beat comes 11 or more cycles after its acceptance. A
# load answered within 10 cycles can only have hit the L1. A hit held up on a
# busy port takes longer and is counted as a miss, so the count is a lower bound.
HIT_BOUND = 10

# Warps by role
LOAD_WARPS = 32
WRITER_WARP = 32
RELEASE_WARP = 40

RESIDENT_LINES = 24
RELEASE_LINES = 4
ROUNDS = 12

# Rounds with releases parked behind a held window store, with releases that need not wait,
# and without releases, which shows that the hits are seen at all
ROUND_KINDS = ("held", "free", "none")
ROUND_NAMES = {"held": "releases parked behind a held window store", "free": "releases parked briefly",
               "none": "no release"}


def timed(env, cu, req):
    """Submit req and note the cycle of its last response beat in issue.answered."""
    issue = env.submit(cu, req)
    issue.answered = None

    async def watch():
        await issue.done.wait()
        issue.answered = env.cycle

    cocotb.start_soon(watch())
    return issue


def latency(issue):
    return issue.answered - issue.accept_cycle


def one_sector_store(rng, warp, line, sem=Sem.RELAXED, scope=Scope.WG):
    sector = rng.randrange(4)
    be = (rng.getrandbits(SECTOR_BYTES) | 1) << (SECTOR_BYTES * sector)
    return store(warp, line, be, rng.randbytes(LINE_BYTES), scope=scope, sem=sem)


def release_request(rng, warp, line):
    """A store-release or a release atomic of any scope."""
    scope = rng.choice(SCOPES)
    if rng.random() < 0.7:
        return one_sector_store(rng, warp, line, Sem.RELEASE, scope)
    return atomic(warp, line, 4 * rng.randrange(LINE_BYTES // 4), Aop.ADD, rng.getrandbits(32), scope=scope,
                  sem=Sem.RELEASE)


def sectors_of(data, sectors):
    return [bytes(data[SECTOR_BYTES * sector:SECTOR_BYTES * (sector + 1)])
            for sector in range(4) if sectors >> sector & 1]


def histogram(values):
    return " ".join(f"{value}:{count}" for value, count in sorted(Counter(values).items()))


async def setup(dut, seed):
    env = Env(dut, seed)
    await env.start(latency=20)
    await env.cycles(INIT_CYCLES + 2)
    env.set_host_latency(20)
    await env.program_window(WINDOW_BASE, WINDOW_LIMIT)
    return env


@cocotb.test()
async def test_parked_release_keeps_hits(dut):
    """Workgroup loads to resident lines hit while releases of their CU are parked.

    Before each round, another CU rewrites every resident line and is acknowledged, so
    the L2 holds new bytes and each L1 still holds older ones. A load that returns, in
    every sector it asked for, bytes other than the rewrite's can only have read its
    L1, and a load that went to the L2 returns the rewrite. In a third of the rounds each
    CU's release waits behind a window store whose write response the host holds, in a
    third it has nothing to wait for, and a third have no release."""
    env = await setup(dut, 601)
    rng = env.rng
    resident = {cu: [line_of(0x10000 + 0x1000 * cu + index) for index in range(RESIDENT_LINES)]
                for cu in range(N_CU)}
    release_lines = {cu: [line_of(0x10000 + 0x1000 * cu + 32 + index) for index in range(RELEASE_LINES)]
                     for cu in range(N_CU)}
    window = {cu: [line_of((WINDOW_BASE >> 7) + 8 * cu + index) for index in range(4)] for cu in range(N_CU)}
    for cu in range(N_CU):
        env.fill_random(resident[cu] + release_lines[cu])
        env.host_fill_random(window[cu])

    rewrite = {}
    hits = Counter()
    loads_of = Counter()
    misses = []
    hit_latency = []
    miss_latency = []
    early_releases = []
    for round_index in range(ROUNDS):
        # Every resident and release line into its CU's L1, one set each, then rewritten by another CU
        for cu in range(N_CU):
            for line in resident[cu] + release_lines[cu]:
                env.submit(cu, load(rng.randrange(LOAD_WARPS), line))
        await env.drain()
        for cu in range(N_CU):
            writer = (cu + 1) % N_CU
            for line in resident[cu]:
                rewrite[line] = rng.randbytes(LINE_BYTES)
                env.submit(writer, store(WRITER_WARP + rng.randrange(8), line, FULL_LINE, rewrite[line],
                                         scope=Scope.DEVICE))
        await env.drain()

        kind = ROUND_KINDS[round_index % len(ROUND_KINDS)]
        held = kind == "held"
        env.hold_host_write_responses(held)
        warp = RELEASE_WARP + round_index % 8
        releases = []
        for cu in range(N_CU if kind != "none" else 0):
            if held:
                env.submit(cu, one_sector_store(rng, warp, rng.choice(window[cu])))
            releases.append(env.submit(cu, release_request(rng, warp, rng.choice(release_lines[cu]))))
        while any(issue.accept_cycle is None for issue in releases):
            await RisingEdge(dut.clk)
        await env.cycles(rng.randint(2, 6))

        loads = []
        for cu in range(N_CU):
            order = list(resident[cu])
            rng.shuffle(order)
            for line in order:
                loads.append((cu, line, timed(env, cu, load(rng.randrange(LOAD_WARPS), line,
                                                            sectors=rng.randint(1, 15)))))
                if rng.random() < 0.15:
                    env.submit(cu, load(rng.randrange(LOAD_WARPS), rng.choice(release_lines[cu]),
                                        sectors=rng.randint(1, 15)))
        for _, _, issue in loads:
            await issue.wait()

        # The host still holds every write response, so no release behind a window store may have answered
        if held:
            early_releases += [(round_index, cu) for cu, issue in enumerate(releases) if issue.response is not None]
            env.hold_host_write_responses(False)
        await env.drain()

        for cu, line, issue in loads:
            assert not issue.response.err, f"cu {cu} load of {line:#012x}: error response"
            returned = sectors_of(issue.response.line_bytes(), issue.req.sectors)
            current = sectors_of(rewrite[line], issue.req.sectors)
            loads_of[kind] += 1
            if all(old != new for old, new in zip(returned, current)):
                hits[kind] += 1
                hit_latency.append(latency(issue))
            else:
                misses.append((round_index, cu, line, issue.req.warp, issue.req.sectors, kind, latency(issue)))
                miss_latency.append(latency(issue))

    await env.finish()
    for kind in ROUND_KINDS:
        dut._log.info("workgroup loads to resident lines, %s: %d of %d hit the L1 (%.1f%%)", ROUND_NAMES[kind],
                      hits[kind], loads_of[kind], 100.0 * hits[kind] / loads_of[kind])
    total = sum(loads_of.values())
    dut._log.info("latency of hits: %s", histogram(hit_latency))
    dut._log.info("latency of misses: %s", histogram(miss_latency))
    assert not early_releases, f"releases answered while the host held the older window store: {early_releases}"
    assert hits["none"] == loads_of["none"], "loads missed the L1 in rounds without a release"
    slow_hits = [value for value in hit_latency if value > HIT_BOUND]
    dut._log.info("%d of %d hits took more than %d cycles", len(slow_hits), len(hit_latency), HIT_BOUND)
    fast_misses = [miss for miss in misses if miss[-1] <= HIT_BOUND]
    assert not fast_misses, (f"{len(fast_misses)} loads returned the L2's bytes within {HIT_BOUND} cycles, "
                             f"first (round, cu, line, warp, sectors, round kind, latency) {fast_misses[0]}")
    assert not misses, (f"{len(misses)} of {total} workgroup loads to resident lines other than the release's "
                        f"line missed the L1 across a parked release, first (round, cu, line, warp, sectors, "
                        f"round kind, latency) {misses[0]}")


def mix_request(rng, warp, line, release_share):
    pick = rng.random()
    if pick < release_share:
        return one_sector_store(rng, warp, line, Sem.RELEASE, rng.choice(SCOPES))
    if pick < 0.45:
        return one_sector_store(rng, warp, line)
    return load(warp, line, sectors=rng.randint(1, 15))


async def run_mix(env, lines, seed, release_share, requests):
    """Random workgroup loads, stores and store-releases from every CU over lines; returns the
    workgroup loads and how many of them were answered within HIT_BOUND cycles."""
    rng = random.Random(seed)
    for cu in range(N_CU):
        for line in lines:
            env.submit(cu, load(rng.randrange(LOAD_WARPS), line))
    await env.drain()

    loads = []
    for _ in range(requests):
        for cu in range(N_CU):
            req = mix_request(rng, rng.randrange(16), rng.choice(lines), release_share)
            if req.op == Op.LOAD:
                loads.append(timed(env, cu, req))
            else:
                env.submit(cu, req)
    await env.drain()
    fast = sum(1 for issue in loads if latency(issue) <= HIT_BOUND)
    return len(loads), fast


@cocotb.test()
async def test_release_mix_hit_rate(dut):
    """A release-heavy mix over a small working set, and the same mix with relaxed stores in
    place of the store-releases. Prints the workgroup-load hit rate of both."""
    env = await setup(dut, 602)
    env.set_cu_delays(0.3, gap_max=4)
    first = [line_of(0x30000 + index) for index in range(16)]
    second = [line_of(0x31000 + index) for index in range(16)]
    env.fill_random(first + second)

    release_loads, release_hits = await run_mix(env, first, 6021, 0.25, 1500)
    relaxed_loads, relaxed_hits = await run_mix(env, second, 6021, 0.0, 1500)
    await env.finish()
    for label, count, fast in (("25% store-releases", release_loads, release_hits),
                               ("relaxed stores only", relaxed_loads, relaxed_hits)):
        dut._log.info("release mix, %s: workgroup-load hit rate %.1f%% (%d of %d answered within %d cycles)",
                      label, 100.0 * fast / count, fast, count, HIT_BOUND)
    assert release_loads and relaxed_loads
