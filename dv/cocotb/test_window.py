"""Rillet-L2 host window tests: window changes, host errors and generations."""

import cocotb
from cocotb.triggers import RisingEdge

from rl_env import atomic, fence, line_of, load, store
from rl_types import LINE_BYTES, N_CU, N_WARP, SECTOR_BYTES, Aop, Op, Scope, Sem
from test_registers import (
    CAUSE_HOST_READ,
    CAUSE_HOST_WRITE,
    ERR_MASK,
    ERR_STATUS,
    GENERATION,
    SCRUB_STATUS,
    WIN_BASE_HI,
    WIN_BASE_LO,
    WIN_CTRL,
    WIN_LIMIT_HI,
    WIN_LIMIT_LO,
    expect_error_state,
    settle,
    setup,
)
from test_top import l2_set_mates, lines_from, random_store

HOST_BYTES = 1 << 20

# A held WIN_CTRL write must end this many cycles after its setup cycle at the latest
HELD_LIMIT = 3000

# Line address bits 31 to 7 of the low window word, 39 to 32 of the high word
WIN_LO_MASK = 0xFFFFFF80


# Host side


class HostMonitor:
    """Host port handshakes, the window each one was issued under, and injected errors.
    A read error answers every beat of a line with SLVERR. A write error answers the burst
    with SLVERR and leaves the host memory as it was, so only the L2 holds the bytes."""

    def __init__(self, env, mon):
        self.env = env
        self.mon = mon
        dut = env.dut
        # Addresses at the block side of any host latency stage
        side = "block_host_" if hasattr(dut, "block_host_arvalid") else "host_"
        self.sig = {name: getattr(dut, side + name) for name in (
            "arvalid", "arready", "araddr", "awvalid", "awready", "awaddr")}
        for name in ("rvalid", "rready", "rlast", "bvalid", "bready", "bresp"):
            self.sig[name] = getattr(dut, f"host_{name}")
        self.reads = []
        self.writes = []
        self.r_last = 0
        self.b_count = 0
        self.bresps = []
        self.read_error_lines = set()
        self.write_error_lines = set()
        self.changes = [(0, False, 0, -1)]
        self.history = [(0, 0)]
        self._inject(env.host)
        mon.hooks.append(self._step)

    def _inject(self, ram):
        monitor = self
        read_if = ram.read_if
        write_if = ram.write_if
        plain_read = read_if._read
        plain_write = write_if._write

        async def read(address, length):
            if address & ~(LINE_BYTES - 1) in monitor.read_error_lines:
                raise IOError(f"injected host read error at {address:#x}")
            return await plain_read(address, length)

        async def write(address, data):
            if address & ~(LINE_BYTES - 1) in monitor.write_error_lines:
                raise IOError(f"injected host write error at {address:#x}")
            await plain_write(address, data)

        read_if._read = read
        write_if._write = write

    def _step(self, edge):
        sig = self.sig
        if int(sig["arvalid"].value) and int(sig["arready"].value):
            self.reads.append((edge, int(sig["araddr"].value)))
        if int(sig["rvalid"].value) and int(sig["rready"].value) and int(sig["rlast"].value):
            self.r_last += 1
        if int(sig["awvalid"].value) and int(sig["awready"].value):
            self.writes.append((edge, int(sig["awaddr"].value)))
        if int(sig["bvalid"].value) and int(sig["bready"].value):
            self.b_count += 1
            self.bresps.append(int(sig["bresp"].value))
        while len(self.history) < edge:
            self.history.append(self.history[-1])
        self.history.append(self.outstanding())

    def outstanding(self):
        return len(self.reads) - self.r_last, len(self.writes) - self.b_count

    def outstanding_at(self, edge):
        """Host reads and writes outstanding after the handshakes of edge."""
        return self.history[edge]

    def window_at(self, edge):
        """Window in effect during the cycle ending at edge: set by writes that ended before it."""
        current = self.changes[0]
        for change in self.changes:
            if change[0] < edge:
                current = change
        return current

    def check_window_use(self):
        """Every host read and write names a line of the window in effect when it was issued."""
        wrong = []
        for kind, transfers in (("read", self.reads), ("write", self.writes)):
            for edge, addr in transfers:
                _, enabled, first, last = self.window_at(edge)
                la = addr >> 7
                if not (enabled and first <= la <= last):
                    wrong.append(f"host {kind} of {addr:#012x} at edge {edge}, window "
                                 f"{'on' if enabled else 'off'} {first:#x} to {last:#x}")
        assert not wrong, "; ".join(wrong[:4]) + (f" ({len(wrong)} in all)" if len(wrong) > 4 else "")


class WindowFilter:
    """Keeps the requests to the named lines away from the scoreboard, whose model knows only
    DRAM; the window tests check those responses themselves. Everything else goes through."""

    def __init__(self, env, lines):
        self.sb = env.sb
        self.lines = set(lines)
        self.own = set()
        env.sb = self

    def __getattr__(self, name):
        return getattr(self.sb, name)

    def on_accept(self, cu, cycle, req):
        if req.op != Op.FENCE and req.line() in self.lines:
            self.own.add((cu, req.warp, req.tag))
            return
        self.sb.on_accept(cu, cycle, req)

    def on_beat(self, cu, cycle, beat):
        key = (cu, beat.warp, beat.tag)
        if key in self.own:
            if beat.last:
                self.own.discard(key)
            return
        self.sb.on_beat(cu, cycle, beat)


async def window_setup(dut, seed, lines, latency=20):
    env, mon = await setup(dut, seed, latency)
    env.apb.timeout_max = -1
    host = HostMonitor(env, mon)
    WindowFilter(env, lines)
    return env, mon, host


async def held_write(env, mon, host, addr, data):
    """A WIN_CTRL write, bounded by a cycle watchdog. At its end no window fetch or
    write-through may be outstanding."""
    task = cocotb.start_soon(mon.write(addr, data, held=True))
    start = mon.edge
    while not task.done():
        assert mon.edge - start <= HELD_LIMIT, (
            f"WIN_CTRL write of {data:#x} still held {HELD_LIMIT} cycles after it began "
            f"(host reads and writes outstanding: {host.outstanding()})")
        await RisingEdge(env.dut.clk)
    transfer = task.result()
    outstanding = host.outstanding_at(transfer.end)
    assert outstanding == (0, 0), (
        f"WIN_CTRL write ended at edge {transfer.end} with host reads and writes outstanding {outstanding}")
    return transfer


async def set_window(env, mon, host, first, last, enable=True):
    """Disable, program lines first to last and enable again. Returns the enabling write."""
    transfer = await held_write(env, mon, host, WIN_CTRL, 0)
    host.changes.append((transfer.end, False, first, last))
    # The environment keeps its own copy of the window for its host checks
    env.window = None
    await mon.write(WIN_BASE_LO, (first << 7) & WIN_LO_MASK)
    await mon.write(WIN_BASE_HI, first >> 25)
    await mon.write(WIN_LIMIT_LO, (last << 7) & WIN_LO_MASK)
    await mon.write(WIN_LIMIT_HI, last >> 25)
    if not enable:
        return None
    transfer = await held_write(env, mon, host, WIN_CTRL, 1)
    host.changes.append((transfer.end, True, first, last))
    env.window = (first, last)
    return transfer


async def disable_window(env, mon, host):
    transfer = await held_write(env, mon, host, WIN_CTRL, 0)
    _, _, first, last = host.changes[-1]
    host.changes.append((transfer.end, False, first, last))
    env.window = None
    return transfer


def describe(req):
    return (f"cu request warp {req.warp} tag {req.tag} op {int(req.op)} scope {int(req.scope)} "
            f"sem {int(req.sem)} line {req.line():#x}")


def apply_store(image, req):
    out = bytearray(image)
    for byte in range(LINE_BYTES):
        if req.be >> byte & 1:
            out[byte] = req.data[byte]
    return bytes(out)


def host_line(env, line):
    return env.host.read(line % HOST_BYTES, LINE_BYTES)


async def device_line(env, cu, line, what, scope=Scope.DEVICE):
    response = await env.run(cu, load(env.rng.randrange(N_WARP), line, scope=scope))
    assert not response.err, f"{what}: load of {line:#x} answered with err"
    return bytes(response.line_bytes())


def differences(seen, expected, others):
    """Byte offsets where seen differs from expected, with where the wrong byte could come from."""
    wrong = [offset for offset in range(LINE_BYTES) if seen[offset] != expected[offset]]
    if not wrong:
        return ""
    sources = [name for name, image in others.items() if all(seen[offset] == image[offset] for offset in wrong)]
    return f"{len(wrong)} bytes differ (first at offset {wrong[0]}), matching {sources or 'no known image'}"


async def wait_write_back(env, line, cycles=2000):
    for _ in range(cycles):
        writes = env.monitor.writes_of(line)
        if writes and writes[-1]["resp"] is not None:
            return writes[-1]
        await RisingEdge(env.dut.clk)
    raise AssertionError(f"line {line:#x} was not written back to DRAM within {cycles} cycles")


# Design review finding 10


@cocotb.test()
async def test_dr10_window_move(dut):
    x_line = line_of(0x1800)
    y_line = line_of(0x1808)
    env, mon, host = await window_setup(dut, 601, [x_line, y_line], latency=30)
    rng = env.rng
    la_x = x_line >> 7
    la_y = y_line >> 7
    images = {}
    for line in (x_line, y_line):
        images[line] = {"host": rng.randbytes(LINE_BYTES), "dram": rng.randbytes(LINE_BYTES)}
        env.host.write(line % HOST_BYTES, images[line]["host"])
        env.memory.write(line, images[line]["dram"])
    mates = l2_set_mates(x_line, 24)
    env.fill_random(mates)

    # X is cached as a window line, with a write-through on top
    await set_window(env, mon, host, la_x, la_x + 3)
    seen = await device_line(env, 0, x_line, "window load")
    assert seen == images[x_line]["host"], "window load of X: " + differences(
        seen, images[x_line]["host"], {"DRAM": images[x_line]["dram"]})
    window_store = store(5, x_line, rng.getrandbits(LINE_BYTES) & rng.getrandbits(LINE_BYTES),
                         rng.randbytes(LINE_BYTES))
    response = await env.run(1, window_store)
    assert not response.err, "window store answered with err"
    host_x = apply_store(images[x_line]["host"], window_store)
    assert host_line(env, x_line) == host_x, "the window store was not written through before its acknowledgment"

    # The window moves away from X, which is now a DRAM line
    await set_window(env, mon, host, la_x + 4, la_x + 7)
    seen = await device_line(env, 2, x_line, "load after the move")
    assert seen == images[x_line]["dram"], "load of X after the window moved: " + differences(
        seen, images[x_line]["dram"], {"host": host_x, "host before the store": images[x_line]["host"]})

    # A partial store makes X dirty; eviction must write DRAM data only
    dram_store = store(6, x_line, rng.getrandbits(LINE_BYTES) & rng.getrandbits(LINE_BYTES),
                       rng.randbytes(LINE_BYTES))
    response = await env.run(3, dram_store)
    assert not response.err, "DRAM store answered with err"
    dram_x = apply_store(images[x_line]["dram"], dram_store)
    seen = await device_line(env, 1, x_line, "load after the DRAM store")
    assert seen == dram_x, "load of X after the store: " + differences(seen, dram_x, {"host": host_x})
    for mate in mates:
        env.submit(rng.randrange(N_CU), load(rng.randrange(N_WARP), mate, scope=Scope.DEVICE))
    await env.drain()
    await wait_write_back(env, x_line)
    assert env.read_line(x_line) == dram_x, "DRAM image of X after eviction: " + differences(
        env.read_line(x_line), dram_x, {"host": host_x})
    assert host_line(env, x_line) == host_x, "host memory of X changed after the window moved away"

    # Reverse: Y is dirty in DRAM terms, then the window grows over it
    dram_store = store(7, y_line, rng.getrandbits(LINE_BYTES) & rng.getrandbits(LINE_BYTES),
                       rng.randbytes(LINE_BYTES))
    response = await env.run(0, dram_store)
    assert not response.err, "store to Y answered with err"
    dram_y = apply_store(images[y_line]["dram"], dram_store)
    seen = await device_line(env, 0, y_line, "load of dirty Y")
    assert seen == dram_y, "load of Y before the window grew: " + differences(seen, dram_y, {})
    writes_before = len(env.monitor.writes_of(y_line))
    await set_window(env, mon, host, la_x + 4, la_y)
    seen = await device_line(env, 2, y_line, "load after the window grew")
    assert seen == images[y_line]["host"], "load of Y after the window grew over it: " + differences(
        seen, images[y_line]["host"], {"DRAM with the store": dram_y, "DRAM": images[y_line]["dram"]})
    written = await wait_write_back(env, y_line)
    assert len(env.monitor.writes_of(y_line)) > writes_before and written["resp"] == 0
    assert env.read_line(y_line) == dram_y, "DRAM image of Y after the window grew: " + differences(
        env.read_line(y_line), dram_y, {"host": images[y_line]["host"]})
    assert host_line(env, y_line) == images[y_line]["host"], "the dirty DRAM data of Y reached the host"

    # Y is a window line now: a store writes through and leaves DRAM alone
    window_store = store(8, y_line, rng.getrandbits(LINE_BYTES), rng.randbytes(LINE_BYTES))
    response = await env.run(3, window_store)
    assert not response.err, "window store to Y answered with err"
    host_y = apply_store(images[y_line]["host"], window_store)
    assert host_line(env, y_line) == host_y, "the store to Y was not written through"
    seen = await device_line(env, 1, y_line, "window load of Y")
    assert seen == host_y, "window load of Y after its store: " + differences(seen, host_y, {"DRAM": dram_y})
    await disable_window(env, mon, host)
    assert env.read_line(y_line) == dram_y, "a window store reached DRAM"
    host.check_window_use()
    mon.check()
    await env.finish()


# Design review case R6


@cocotb.test()
async def test_window_disable_under_traffic(dut):
    flags = lines_from(0x1400, 16)
    env, mon, host = await window_setup(dut, 602, flags, latency=20)
    rng = env.rng
    env.set_axi_pauses(0.15)
    env.set_cu_delays(0.1, gap_max=4)
    allowed = {}
    for line in flags:
        host_image = rng.randbytes(LINE_BYTES)
        dram_image = rng.randbytes(LINE_BYTES)
        env.host.write(line % HOST_BYTES, host_image)
        env.memory.write(line, dram_image)
        allowed[line] = [{host_image[offset], dram_image[offset]} for offset in range(LINE_BYTES)]
    others = lines_from(0x9000, 8)
    env.fill_random(others)
    la_first = flags[0] >> 7
    la_last = flags[-1] >> 7
    await set_window(env, mon, host, la_first, la_last)

    issues = []
    running = True

    def next_request(cu):
        warp = 8 * cu + rng.randrange(8)
        line = rng.choice(flags)
        pick = rng.random()
        if pick < 0.45:
            return load(warp, line, scope=Scope.SYSTEM, sem=Sem.ACQUIRE, sectors=rng.randint(1, 15))
        if pick < 0.75:
            req = random_store(rng, warp, line)
            req.scope = rng.choice((Scope.DEVICE, Scope.SYSTEM))
            for byte in range(LINE_BYTES):
                if req.be >> byte & 1:
                    allowed[line][byte].add(req.data[byte])
            return req
        if pick < 0.9:
            return load(warp, line, scope=rng.choice((Scope.WG, Scope.DEVICE)), sectors=rng.randint(1, 15))
        return load(warp, rng.choice(others), scope=Scope.DEVICE)

    async def feed(cu):
        while running:
            if len(env.cus[cu].queue) < 6:
                issues.append(env.submit(cu, next_request(cu)))
            await RisingEdge(dut.clk)

    for cu in range(3):
        cocotb.start_soon(feed(cu))

    held = []
    for round_index in range(6):
        await env.cycles(rng.randrange(200, 700))
        transfer = await disable_window(env, mon, host)
        held.append(transfer.access)
        assert await mon.read(WIN_CTRL) == 0, "WIN_CTRL.ENABLE still set"
        assert await mon.read(ERR_STATUS) == 0, "ERR_STATUS set under window traffic"
        await env.cycles(rng.randrange(100, 400))
        late = [(edge, addr) for edge, addr in host.reads + host.writes if edge > transfer.end]
        assert not late, f"host transfers after the window was disabled: {late[:4]}"
        transfer = await held_write(env, mon, host, WIN_CTRL, 1)
        host.changes.append((transfer.end, True, la_first, la_last))
        env.window = (la_first, la_last)
    running = False
    await env.drain()
    env.log.info("WIN_CTRL writes held for %s access cycles", held)

    # No request lost, none failed, and every returned byte is one somebody wrote
    wrong = []
    for issue in issues:
        response = issue.response
        assert response is not None, f"no response to {describe(issue.req)}"
        assert not response.err, f"error response to {describe(issue.req)}"
        req = issue.req
        if req.op != Op.LOAD or req.line() not in allowed:
            continue
        data = response.line_bytes()
        for sector in range(4):
            if not req.sectors >> sector & 1:
                continue
            for offset in range(SECTOR_BYTES * sector, SECTOR_BYTES * (sector + 1)):
                if data[offset] not in allowed[req.line()][offset]:
                    wrong.append(f"{req.line():#x}+{offset}")
    assert not wrong, f"{len(wrong)} loaded bytes were never written by anybody: {wrong[:6]}"
    assert host.reads and host.writes, "the traffic reached no host line"
    host.check_window_use()
    mon.check()
    await env.finish()


# Host errors


@cocotb.test()
async def test_window_host_errors(dut):
    lines = lines_from(0x1600, 8)
    env, mon, host = await window_setup(dut, 603, lines, latency=40)
    rng = env.rng
    images = {}
    for line in lines:
        images[line] = rng.randbytes(LINE_BYTES)
        env.host.write(line % HOST_BYTES, images[line])
        env.memory.write(line, rng.randbytes(LINE_BYTES))
    await set_window(env, mon, host, lines[0] >> 7, lines[-1] >> 7)

    # Host read error: every load and atomic waiting on the fetch gets an error
    bad = lines[0]
    host.read_error_lines.add(bad)
    waiting = [env.submit(cu, load(10 + cu, bad, scope=rng.choice((Scope.WG, Scope.DEVICE, Scope.SYSTEM)),
                                   sectors=rng.randint(1, 15))) for cu in range(N_CU)]
    waiting.append(env.submit(1, atomic(30, bad, 8, Aop.ADD, 5)))
    for issue in waiting:
        response = await issue.wait()
        assert response.err and len(response.beats) == 1, (
            f"{describe(issue.req)} after a host read error: {len(response.beats)} beats, err {response.err}")
    await settle(env)
    await expect_error_state(mon, 1 << CAUSE_HOST_READ, CAUSE_HOST_READ, bad, "host read error")
    await mon.write(ERR_STATUS, ERR_MASK)
    host.read_error_lines.discard(bad)
    seen = await device_line(env, 2, bad, "load after the read error")
    assert seen == images[bad], "load after the host read error: " + differences(seen, images[bad], {})

    # Host write error on a store: the acknowledgment carries err and the L2 keeps the bytes
    target = lines[1]
    host.write_error_lines.add(target)
    window_store = store(12, target, rng.getrandbits(LINE_BYTES) & rng.getrandbits(LINE_BYTES),
                         rng.randbytes(LINE_BYTES))
    response = await env.run(0, window_store)
    assert response.err, "store with a host write error acknowledged without err"
    await settle(env)
    await expect_error_state(mon, 1 << CAUSE_HOST_WRITE, CAUSE_HOST_WRITE, target, "host write error")
    assert host_line(env, target) == images[target], "the failed write-through changed host memory"
    host.write_error_lines.discard(target)
    expected = apply_store(images[target], window_store)
    seen = await device_line(env, 3, target, "load after the failed write-through")
    assert seen == expected, "L2 copy after the failed write-through: " + differences(
        seen, expected, {"host": images[target]})
    await mon.write(ERR_STATUS, ERR_MASK)

    # ... and on an atomic
    target = lines[2]
    old = int.from_bytes(images[target][16:20], "little")
    host.write_error_lines.add(target)
    response = await env.run(1, atomic(31, target, 16, Aop.ADD, 7))
    assert response.err, "atomic with a host write error answered without err"
    await settle(env)
    await expect_error_state(mon, 1 << CAUSE_HOST_WRITE, CAUSE_HOST_WRITE, target, "atomic write-through error")
    host.write_error_lines.discard(target)
    seen = await device_line(env, 0, target, "load after the failed atomic write-through")
    assert int.from_bytes(seen[16:20], "little") == (old + 7) & 0xFFFFFFFF, "the L2 lost the atomic's result"
    await mon.write(ERR_STATUS, ERR_MASK)
    await expect_error_state(mon, 0, 0, 0, "cleared")
    host.check_window_use()
    mon.check()
    await env.finish()


# Generations


@cocotb.test()
async def test_generation_advance(dut):
    lines = lines_from(0x1700, 8)
    env, mon, host = await window_setup(dut, 604, lines, latency=20)
    rng = env.rng
    for line in lines:
        env.host.write(line % HOST_BYTES, rng.randbytes(LINE_BYTES))
        env.memory.write(line, rng.randbytes(LINE_BYTES))
    dram_lines = lines_from(0xA000, 4)
    env.fill_random(dram_lines)
    await set_window(env, mon, host, lines[0] >> 7, lines[-1] >> 7)
    assert await mon.read(GENERATION) == 0, "GENERATION not zero after reset"

    seen_status = []
    polling = True

    async def poll_scrub():
        while polling:
            seen_status.append(await mon.read(SCRUB_STATUS))

    def acquire(warp):
        kind = rng.randrange(5)
        if kind == 0:
            return load(warp, rng.choice(lines + dram_lines), scope=Scope.SYSTEM, sem=Sem.ACQUIRE)
        if kind == 1:
            return fence(warp, sem=Sem.ACQUIRE, scope=Scope.SYSTEM)
        if kind == 2:
            return fence(warp, sem=Sem.ACQ_REL, scope=Scope.SYSTEM)
        return atomic(warp, rng.choice(dram_lines), 4 * rng.randrange(32), Aop.ADD, 1, scope=Scope.SYSTEM,
                      sem=rng.choice((Sem.ACQUIRE, Sem.ACQ_REL)))

    def no_advance(warp):
        kind = rng.randrange(4)
        if kind == 0:
            return fence(warp, sem=Sem.ACQUIRE, scope=Scope.DEVICE)
        if kind == 1:
            return fence(warp, sem=Sem.RELEASE, scope=Scope.SYSTEM)
        if kind == 2:
            return load(warp, rng.choice(lines), scope=Scope.SYSTEM)
        return load(warp, rng.choice(dram_lines), scope=Scope.DEVICE, sem=Sem.ACQUIRE)

    # One acquire at a time: one advance each, modulo 16
    poller = cocotb.start_soon(poll_scrub())
    generation = 0
    for step in range(40):
        cu = rng.randrange(N_CU)
        response = await env.run(cu, acquire(rng.randrange(N_WARP)))
        assert not response.err, f"system-scope acquire {step} answered with err"
        generation = (generation + 1) % 16
        value = await mon.read(GENERATION)
        assert value == generation, f"GENERATION reads {value} after {step + 1} acquires, expected {generation}"
        if step % 3 == 0:
            response = await env.run(rng.randrange(N_CU), no_advance(rng.randrange(N_WARP)))
            assert not response.err
            value = await mon.read(GENERATION)
            assert value == generation, f"GENERATION moved to {value} on a request that is no system-scope acquire"
        env.submit(rng.randrange(N_CU), load(rng.randrange(N_WARP), rng.choice(lines), scope=Scope.DEVICE))

    # Overlapping acquires from every port can share advances
    before = await mon.read(GENERATION)
    burst = []
    for index in range(120):
        burst.append(env.submit(index % N_CU, fence(rng.randrange(N_WARP), sem=Sem.ACQUIRE, scope=Scope.SYSTEM)))
    await env.drain()
    polling = False
    await poller
    assert all(not issue.response.err for issue in burst), "system-scope fence answered with err"
    after = await mon.read(GENERATION)
    env.log.info("GENERATION %d before and %d after 120 overlapping acquires", before, after)

    reserved = [value for value in seen_status if value & ~0x10F]
    assert not reserved, f"SCRUB_STATUS reserved bits set: {reserved[:4]}"
    sweeping = sum(1 for value in seen_status if value & 0xF)
    assert sweeping, (f"SCRUB_STATUS never showed a sweep in {len(seen_status)} reads over more than 16 "
                      "advances, so a generation value was reused without one")
    env.log.info("SCRUB_STATUS: %d reads, %d sweeping, %d with an advance waiting", len(seen_status), sweeping,
                 sum(1 for value in seen_status if value & 0x100))
    await env.cycles(2000)
    final = await mon.read(SCRUB_STATUS)
    assert not final & 0x100, "a generation advance still waits with no acquire left"
    host.check_window_use()
    mon.check()
    await env.finish()
