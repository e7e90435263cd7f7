"""Rillet-L2 corner cases: read errors behind installed sectors, WIN_CTRL holds under load, one-cycle reset."""

import random

import cocotb
from cocotb.triggers import RisingEdge

from rl_env import (
    INIT_CYCLES,
    REG_WIN_CTRL,
    Env,
    fence,
    line_of,
    load,
    store,
)
from rl_types import LINE_BYTES, N_CU, SECTOR_BYTES, Op, Scope, Sem, bank_of
from sizes import package_sizes
from test_top import l2_set_mates

SIZES = package_sizes()
N_WARP = SIZES["N_WARP"]
REDUCED = SIZES != package_sizes("")

# A window at 512 GiB, as in the system-scope tests
WINDOW_BASE = 0x80_0000_0000
WINDOW_LA = WINDOW_BASE >> 7

# APB register ID and its value (Interface specification, Registers)
REG_ID = 0x000
ID_VALUE = 0x524C0100

# Cycles a held WIN_CTRL write may take under the hold test's traffic, and its loads of each CU
HOLD_LIMIT = 3000
LOADS_PER_CU = 2400


def sector_span(sectors):
    return [sector for sector in range(4) if sectors >> sector & 1]


def check_against_model(env, cu, issue, what):
    """Every byte of the requested sectors of an answered load is one the model allows now.
    Only for tests without stores, where the allowed values cannot have moved on since."""
    response = issue.response
    if response.err:
        return
    data = response.line_bytes()
    line = issue.req.line()
    for sector in sector_span(issue.req.sectors):
        for offset in range(sector * SECTOR_BYTES, (sector + 1) * SECTOR_BYTES):
            allowed = env.sb.allowed_values(cu, issue.req, line + offset)
            assert data[offset] in allowed, (
                f"{what}: byte {offset} of line {line:#012x} read {data[offset]:#04x}, the model allows "
                f"{sorted(value for value in allowed if value is not None)}")


async def wait_until(env, cycle):
    while env.cycle < cycle:
        await RisingEdge(env.dut.clk)


def pauses(rng, chance):
    while True:
        yield rng.random() < chance


# Read errors behind installed sectors


# Warp and sector mask of each load, in issue order
FILL_ERROR_LOADS = ((2, 0b0010), (5, 0b1011), (1, 0b1010), (4, 0b0110), (3, 0b1111), (0, 0b1111))


@cocotb.test()
async def test_fill_error_after_install(dut):
    """One cold line, SLVERR on the beat of sector 3 only. Warp 2's fetch of sector 1 installs it, the
    chained fetch of sectors 0, 1 and 3 fails, and warp 4 then hits sector 1 and misses sector 2."""
    env = Env(dut, 701)
    await env.start(latency=60)
    rng = env.rng

    # The first round has warp 2's load accepted at cycle 399, the others vary the latency
    rounds = [(60, 399), (60, None), (40, None), (100, None), (150, None), (20, None), (80, None)]
    for index, (latency, start) in enumerate(rounds):
        line = line_of(0x41_0000 + 0x40 * index)
        env.fill_random([line])
        env.set_latency(latency)
        env.read_error_sectors.add(line + 3 * SECTOR_BYTES)
        if start is not None:
            await wait_until(env, start - 2)
        issues = [env.submit(0, load(warp, line, sectors=sectors)) for warp, sectors in FILL_ERROR_LOADS]
        await env.drain()
        dut._log.info("round %d: %s", index, ", ".join(
            f"warp {issue.req.warp} accepted at {issue.accept_cycle} err {issue.response.err}" for issue in issues))

        for issue in issues:
            what = f"round {index} warp {issue.req.warp} sectors {issue.req.sectors:#06b}"
            if issue.req.sectors & 0b1000:
                assert issue.response.err, f"{what}: answered without err, but every fetch of sector 3 fails"
            check_against_model(env, 0, issue, what)
        env.read_error_sectors.clear()

        # Later hits of the line read what memory holds
        later = [env.submit(0, load(warp, line, sectors=rng.randint(1, 15))) for warp in range(6)]
        later.append(env.submit(1, load(7, line, scope=Scope.DEVICE)))
        await env.drain()
        for issue in later:
            assert not issue.response.err, f"round {index}: load after the errors answered with err"
            check_against_model(env, issue.cu, issue, f"round {index} later load")

    assert env.failed_lines, "no read error was injected"
    await env.finish()


@cocotb.test()
async def test_random_read_errors(dut):
    """Workgroup and device loads in clusters of one CU and line, over DRAM and window lines that
    evict each other in the L2, while whole bursts and single beats fail at random."""
    env = Env(dut, 702)
    await env.start(latency=0)
    await env.cycles(INIT_CYCLES + 2)
    rng = env.rng
    await env.program_window(WINDOW_BASE, WINDOW_BASE + (1 << 32) - LINE_BYTES)

    dram = []
    for first in (line_of(0x52_0000), line_of(0x52_0001)):
        dram += [first] + l2_set_mates(first, 19)
    window = []
    for first in (line_of(WINDOW_LA + 2), line_of(WINDOW_LA + 3)):
        window += [first] + l2_set_mates(first, 19)
    env.fill_random(dram)
    env.host_fill_random(window)
    lines = dram + window

    env.set_axi_pauses(0.05)
    cocotb.start_soon(env.vary_latency(300, 0, 120))
    cocotb.start_soon(env.vary_host_latency(300, 0, 120))

    async def inject():
        while True:
            env.read_error_lines.clear()
            env.read_error_sectors.clear()
            env.read_error_lines.update(rng.sample(lines, 3))
            for line in rng.sample(lines, 6):
                env.read_error_sectors.add(line + SECTOR_BYTES * rng.randrange(4))
            await env.cycles(rng.randint(50, 300))

    injector = cocotb.start_soon(inject())
    for _ in range(700):
        cu = rng.randrange(N_CU)
        line = rng.choice(lines)
        for _ in range(rng.randint(2, 6)):
            scope = Scope.WG if rng.random() < 0.85 else Scope.DEVICE
            env.submit(cu, load(rng.randrange(N_WARP), line, scope=scope, sectors=rng.randint(1, 15)))
        if rng.random() < 0.3:
            await env.cycles(rng.randint(1, 20))
    await env.drain()
    injector.cancel()
    env.read_error_lines.clear()
    env.read_error_sectors.clear()
    errors = env.sb.stats["read_errors"]
    dut._log.info("%d of %d loads answered with a read error, %d lines failed", errors, env.sb.stats["requests"],
                  len(env.failed_lines))
    assert errors, "no load answered with a read error"

    # Every CU reads every line again, from its L1 and from the L2
    for line in lines:
        for cu in range(N_CU):
            env.submit(cu, load(rng.randrange(N_WARP), line))
            env.submit(cu, load(rng.randrange(N_WARP), line, scope=Scope.DEVICE))
    await env.finish()


# WIN_CTRL holds under window load


@cocotb.test()
async def test_window_hold_progress(dut):
    """Every warp of every CU loads 40 window lines of bank 2 at full rate while WIN_CTRL is written
    with 1 again and again. Host reads take 250 to 1,000 cycles, ARREADY is high in half of the cycles
    and RVALID in 60 %."""
    env = Env(dut, 703)
    await env.start(latency=0)
    await env.cycles(INIT_CYCLES + 2)
    rng = env.rng
    env.apb.timeout_max = -1
    await env.program_window(WINDOW_BASE, WINDOW_BASE + 255 * LINE_BYTES)
    lines = [line_of(WINDOW_LA + index) for index in range(256) if bank_of(line_of(WINDOW_LA + index)) == 2][:40]
    env.host_fill_random(lines)

    cocotb.start_soon(env.vary_host_latency(1, 250, 1000))
    env.host.read_if.r_channel.set_pause_generator(pauses(random.Random(rng.getrandbits(32)), 0.4))
    hold_rng = random.Random(rng.getrandbits(32))

    async def drive_ar_ready():
        while True:
            dut.host_ar_hold.value = int(hold_rng.random() < 0.5)
            await RisingEdge(dut.clk)

    cocotb.start_soon(drive_ar_ready())

    writes = []
    stop = False

    async def rewrite_control():
        while not stop:
            await env.cycles(rng.randint(0, 20))
            start = env.cycle
            task = cocotb.start_soon(env.apb.write(REG_WIN_CTRL, 1, strb=1))
            while not task.done():
                assert env.cycle - start <= HOLD_LIMIT, (
                    f"WIN_CTRL write begun at cycle {start} still held after {HOLD_LIMIT} cycles, "
                    f"{sum(len(cu.outstanding) for cu in env.cus)} requests and {host_reads_open(env)} host "
                    "reads outstanding")
                await RisingEdge(dut.clk)
            writes.append(env.cycle - start)

    writer = cocotb.start_soon(rewrite_control())
    scopes = (Scope.WG, Scope.DEVICE, Scope.SYSTEM)
    for _ in range(LOADS_PER_CU // N_WARP):
        for cu in range(N_CU):
            for warp in range(N_WARP):
                env.submit(cu, load(warp, rng.choice(lines), scope=rng.choice(scopes), sectors=rng.randint(1, 15)))
    await env.drain()
    stop = True
    await writer
    assert writes, "no WIN_CTRL write completed"
    dut._log.info("%d WIN_CTRL writes, longest %d cycles; %d host reads", len(writes), max(writes),
                  len(env.host_monitor.reads))
    await env.finish()


# One-cycle reset


@cocotb.test()
async def test_reset_one_cycle(dut):
    """System-scope acquire fences and device loads of window lines in flight on every CU, then reset
    for exactly one cycle, with CU requests and an APB read presented in the first cycle after it."""
    env = Env(dut, 704)
    # The 64 cycles of the tag clear are those of the product's 64 L2 sets
    if REDUCED:
        env.init_cycles = 0
    await env.start(latency=20)
    await env.cycles(INIT_CYCLES + 2)
    rng = env.rng
    env.set_host_latency(60)
    window_limit = WINDOW_BASE + (1 << 32) - LINE_BYTES
    window = [line_of(WINDOW_LA + index) for index in range(16)]
    dram = [line_of(0x61_0000 + index) for index in range(8)]
    env.host_fill_random(window)
    env.fill_random(dram)

    # A CU queue holds everything behind a request of a warp whose fence is open, so each fence warp
    # has one fence, after the loads of the other warps
    fence_warps = range(max(1, N_WARP // 8))
    load_warps = range(len(fence_warps), N_WARP)
    await env.program_window(WINDOW_BASE, window_limit)
    for episode in range(4):
        for cu in range(N_CU):
            for _ in range(6):
                env.submit(cu, load(rng.choice(load_warps), rng.choice(window), scope=Scope.DEVICE,
                                    sectors=rng.randint(1, 15)))
            for warp in fence_warps:
                env.submit(cu, fence(warp, Sem.ACQUIRE, Scope.SYSTEM))

        # Reset in the first to fourth cycle in which every CU has both in flight
        wanted = rng.randint(1, 4)
        for _ in range(2000):
            in_flight = [fences_and_loads(cu) for cu in env.cus]
            ready = all(kinds == (True, True) for kinds in in_flight) and host_reads_open(env) > 0
            wanted -= ready
            if not wanted:
                break
            await RisingEdge(dut.clk)
        dut._log.info("episode %d: reset at cycle %d, %d host reads open", episode, env.cycle, host_reads_open(env))
        assert all(kinds == (True, True) for kinds in in_flight) and host_reads_open(env), (
            f"episode {episode}: not every CU has a fence and a load in flight ({in_flight}), or no host read "
            "is open")

        await env.reset_assert()
        first = [env.submit(cu, store(0, dram[cu], (1 << LINE_BYTES) - 1, rng.randbytes(LINE_BYTES)))
                 for cu in range(N_CU)]
        following = [env.submit(cu, load(N_WARP - 1, dram[cu])) for cu in range(N_CU)]
        apb = cocotb.start_soon(first_cycle_read(env))
        await env.reset_release(0)
        await RisingEdge(dut.clk)
        assert dut.cu_req_valid.value.to_unsigned() == (1 << N_CU) - 1, "requests not valid in the first cycle"
        await apb
        await env.drain()
        for issue in first + following:
            assert not issue.response.err, f"episode {episode}: request after reset answered with err"

        # Window traffic again, with the model judging every answer
        await env.program_window(WINDOW_BASE, window_limit)
        for cu in range(N_CU):
            for warp in range(N_WARP):
                env.submit(cu, load(warp, rng.choice(window), scope=rng.choice((Scope.WG, Scope.DEVICE)),
                                    sectors=rng.randint(1, 15)))
                env.submit(cu, load(warp, rng.choice(dram), sectors=rng.randint(1, 15)))
            for warp in fence_warps:
                env.submit(cu, fence(warp, Sem.ACQUIRE, Scope.SYSTEM))
                env.submit(cu, load(warp, rng.choice(window), sectors=rng.randint(1, 15)))
        await env.drain()
    await env.finish()
    env.check_reset_faults()


def host_reads_open(env):
    return sum(len(reads) for reads in env.host_monitor.read_open.values())


def fences_and_loads(cu):
    """Whether a fence and a load of the CU driver are accepted and unanswered."""
    kinds = {issue.req.op for issue in cu.outstanding.values()}
    return Op.FENCE in kinds, Op.LOAD in kinds


async def first_cycle_read(env):
    """APB read of ID whose setup cycle is the first cycle after reset. Started in the cycle reset is
    released, it drives the bus itself, as the APB master is idle."""
    dut = env.dut
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = REG_ID
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    access = 0
    while True:
        await RisingEdge(dut.clk)
        access += 1
        if int(dut.apb_pready.value):
            break
        assert access < 16, "APB read in the first cycle after reset never completed"
    rdata = int(dut.apb_prdata.value)
    slverr = int(dut.apb_pslverr.value)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    assert not slverr and rdata == ID_VALUE, f"APB read of ID after reset: PRDATA {rdata:#x}, PSLVERR {slverr}"
    assert access == 1, f"APB read of ID after reset took {access} access cycles"
