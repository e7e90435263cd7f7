"""Directed top-level tests for request mixes that the other suites rarely produce."""

import cocotb

from rl_env import Env, line_of, load, store
from rl_types import LINE_BYTES, N_CU, N_WARP, SECTOR_BYTES, Scope
from test_top import FULL_LINE, l2_set_mates

SECTOR_MASK = (1 << SECTOR_BYTES) - 1
L2_WAYS = 16


async def setup(dut, seed, latency=0):
    env = Env(dut, seed)
    await env.start(latency)
    return env


async def check_loads_of(env, lines):
    for line in lines:
        for cu in range(N_CU):
            env.submit(cu, load(env.rng.randrange(N_WARP), line, scope=Scope.DEVICE))
    await env.drain()


@cocotb.test()
async def test_fill_malformed_second_beat(dut):
    """Loads alternate with two-beat stores whose second beat has a byte outside the
    sector mask. The first beat is well formed, so the store is found malformed only at
    its second beat. Every round adds one load before the next store on each port, so
    the stores fall at 96 different offsets from the port's earlier requests."""
    env = await setup(dut, 301, latency=4)
    rng = env.rng
    lines = [line_of(0x5000 + index) for index in range(8)]
    env.fill_random(lines)

    issues = []
    for _ in range(96):
        for cu in range(N_CU):
            line = rng.choice(lines)
            env.submit(cu, load(rng.randrange(N_WARP), line, sectors=rng.choice((0x1, 0x3, 0xF))))
            # Sectors 0 and 2; the second beat also writes a byte of sector 3
            be = SECTOR_MASK | (1 << rng.randrange(2 * SECTOR_BYTES, 3 * SECTOR_BYTES)) \
                | (1 << rng.randrange(3 * SECTOR_BYTES, 4 * SECTOR_BYTES))
            bad = store(rng.randrange(N_WARP), line, be, rng.randbytes(LINE_BYTES), sectors=0x5)
            issues.append(env.submit(cu, bad, expect_err=True))
        await env.drain()

    for issue in issues:
        response = issue.response
        assert response.err and len(response.beats) == 1, f"malformed store answered with {response}"
    await check_loads_of(env, lines)
    await env.finish()


@cocotb.test()
async def test_fill_store_meets_fetch(dut):
    """A device load misses, and stores of other CUs to the same line follow it after
    0 to 119 cycles, so that some reach the bank while the fetch is returning. Every
    load and store is checked by the scoreboard, and every line is read back."""
    latency = 40
    env = await setup(dut, 302, latency=latency)
    rng = env.rng
    lines = []
    for delay in range(120):
        line = line_of(0x9000 + delay)
        lines.append(line)
        env.fill_random([line])
        env.submit(0, load(rng.randrange(N_WARP), line, scope=Scope.DEVICE))
        await env.cycles(delay)
        for cu in (1, 2):
            sector = rng.randrange(4)
            be = rng.getrandbits(SECTOR_BYTES) << (SECTOR_BYTES * sector) or SECTOR_MASK << (SECTOR_BYTES * sector)
            env.submit(cu, store(rng.randrange(N_WARP), line, be, rng.randbytes(LINE_BYTES)))
            await env.cycles(1)
        env.submit(3, load(rng.randrange(N_WARP), line, scope=Scope.DEVICE))
        await env.drain()

    await check_loads_of(env, lines)
    await env.finish()


@cocotb.test()
async def test_fill_writeback_buffer_full(dut):
    """Full-line stores make every way of one L2 set dirty. Then, at 200-cycle latency,
    the four ports miss on eight more lines of that set at once, so eight dirty victims
    need the bank's four write-back entries while the first write responses are still
    200 cycles away. DRAM must end with the stored data of every line that was written
    back, and every line reads back through the scoreboard."""
    env = await setup(dut, 303, latency=20)
    rng = env.rng
    base = line_of(0xA000)
    lines = [base] + l2_set_mates(base, L2_WAYS + 7)
    env.fill_random(lines)
    dirty, missing = lines[:L2_WAYS], lines[L2_WAYS:]

    stored = {}
    for index, line in enumerate(dirty):
        stored[line] = rng.randbytes(LINE_BYTES)
        env.submit(index % N_CU, store(index % N_WARP, line, FULL_LINE, stored[line]))
    await env.drain()

    env.set_latency(200)
    for index, line in enumerate(missing):
        env.submit(index % N_CU, load(rng.randrange(N_WARP), line, scope=Scope.DEVICE))
    await env.drain()
    await env.cycles(600)

    written_back = [line for line in dirty if env.monitor.writes_of(line)]
    assert len(written_back) >= len(missing), f"only {len(written_back)} dirty lines were written back"
    for line in written_back:
        assert env.read_line(line) == stored[line], f"DRAM line {line:#x} differs from its stores"
    env.set_latency(20)
    await check_loads_of(env, lines)
    await env.finish()
