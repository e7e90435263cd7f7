"""Bank-level tests of rl_l2_bank against a byte model of memory."""

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiBus, AxiRam

N_CU = 4
XRSP_DEPTH = 6
LINE = 128
SECTOR = 32
OP_LOAD, OP_STORE, OP_ATOMIC = 0, 1, 2
RAM_SIZE = 1 << 21
TAGS = RAM_SIZE // (LINE * 256)

REQ_FIELDS = [("warp", 6), ("tag", 8), ("fill", 1), ("mshr", 5), ("epoch", 1),
              ("op", 3), ("aop", 4), ("asize", 1), ("scope", 2), ("sem", 2),
              ("laddr", 33), ("sectors", 4), ("src", 2), ("half", 1), ("last", 1),
              ("be", 64), ("data", 512)]
RSP_FIELDS = [("warp", 6), ("tag", 8), ("fill", 1), ("mshr", 5), ("epoch", 1),
              ("op", 3), ("dst", 2), ("half", 1), ("err", 1), ("last", 1), ("data", 512)]


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def bank_of(laddr):
    fold = 0
    for pair in range(33 // 2):
        fold ^= (laddr >> (2 * pair)) & 3
    return fold ^ ((laddr >> 32) & 1)


def laddr_of(bank, set_idx, tag):
    laddr = (tag << 8) | (set_idx << 2)
    return laddr | (bank ^ bank_of(laddr))


def halves_of(sectors):
    return [half for half in range(2) if (sectors >> (2 * half)) & 3]


class Bench:
    def __init__(self, dut, latency=0):
        self.dut = dut
        self.ram = AxiRam(AxiBus.from_prefix(dut, "axi"), dut.clk, dut.rst_n,
                          reset_active_level=False, size=RAM_SIZE)
        for interface in (self.ram.read_if, self.ram.write_if):
            interface.log.setLevel(logging.WARNING)
        self.latency = latency
        self.err_sectors = set()
        self.err_events = []
        plain_read = self.ram.read_if._read

        async def read(address, length):
            if (address // SECTOR) in self.err_sectors:
                raise IOError("injected read error")
            if self.latency and address % LINE == 0:
                await ClockCycles(dut.clk, self.latency)
            return await plain_read(address, length)

        self.ram.read_if._read = read
        init = bytes(random.getrandbits(8) for _ in range(RAM_SIZE))
        self.ram.write(0, init)
        self.mem = bytearray(init)
        self.queue = []
        self.outstanding = {}
        self.next_id = 0
        self.room = [1] * N_CU
        self.occupancy = [0] * N_CU
        self.credit_due = [[] for _ in range(N_CU)]
        self.credit_delay = (1, 4)
        self.cycle = 0
        self.accepted = 0
        self.completed = 0
        self.last_rsp_cycle = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.req_valid.value = 0
        dut.req_bits.value = 0
        dut.rsp_credit.value = 0
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        cocotb.start_soon(self.driver())
        cocotb.start_soon(self.monitor())
        for _ in range(200):
            await RisingEdge(dut.clk)
            if dut.init_done.value == 1:
                return
        assert False, "init_done never rose"

    # Requests
    def new_id(self):
        ident = self.next_id
        self.next_id = (self.next_id + 1) % (48 * 256)
        assert ident not in self.outstanding, "request id reused while outstanding"
        return ident // 256, ident % 256

    def load(self, laddr, sectors, src=None):
        self.queue.append(dict(op=OP_LOAD, laddr=laddr, sectors=sectors,
                               src=random.randrange(N_CU) if src is None else src))

    def store(self, laddr, sectors, mask=None, src=None):
        if mask is None:
            mask = 0
            for sector in range(4):
                if (sectors >> sector) & 1:
                    mask |= random.choice([(1 << 32) - 1, random.getrandbits(32) | 1]) << (32 * sector)
        data = bytes(random.getrandbits(8) for _ in range(LINE))
        self.queue.append(dict(op=OP_STORE, laddr=laddr, sectors=sectors, mask=mask, data=data,
                               src=random.randrange(N_CU) if src is None else src))

    def atomic(self, laddr, src=0):
        self.queue.append(dict(op=OP_ATOMIC, laddr=laddr, sectors=1, mask=0xF, data=bytes(LINE),
                               src=src))

    def beats_of(self, req):
        if req["op"] == OP_LOAD:
            return [dict(half=halves_of(req["sectors"])[0], be=0, data=0)]
        beats = []
        for half in halves_of(req["sectors"]):
            be = (req["mask"] >> (64 * half)) & ((1 << 64) - 1)
            data = int.from_bytes(req["data"][64 * half:64 * half + 64], "little")
            beats.append(dict(half=half, be=be, data=data))
        return beats

    def accept(self, req):
        base = req["laddr"] * LINE
        expect = dict(req=req, beats=[], err=False)
        if req["op"] == OP_LOAD:
            expect["data"] = bytes(self.mem[base:base + LINE])
            expect["err"] = any((req["sectors"] >> s) & 1 and (req["laddr"] * 4 + s) in self.err_sectors
                                for s in range(4))
        elif req["op"] == OP_STORE:
            for byte in range(LINE):
                if (req["mask"] >> byte) & 1:
                    self.mem[base + byte] = req["data"][byte]
        else:
            expect["err"] = True
        self.outstanding[(req["warp"], req["tag"])] = expect
        self.accepted += 1

    async def driver(self):
        dut = self.dut
        current = None
        beats = []
        while True:
            if current is None and self.queue and self.room[self.queue[0]["src"]]:
                current = self.queue.pop(0)
                current["warp"], current["tag"] = self.new_id()
                beats = self.beats_of(current)
            if current is not None:
                beat = beats[0]
                fields = dict(current, half=beat["half"], last=int(len(beats) == 1), be=beat["be"],
                              data=beat["data"])
                dut.req_valid.value = 1
                dut.req_bits.value = pack(REQ_FIELDS, fields)
            else:
                dut.req_valid.value = 0
            await ReadOnly()
            fire = current is not None and dut.req_ready.value == 1
            await RisingEdge(dut.clk)
            if fire:
                beats.pop(0)
                if not beats:
                    self.accept(current)
                    current = None

    async def monitor(self):
        dut = self.dut
        while True:
            await ReadOnly()
            self.cycle += 1
            room = dut.rsp_room.value.to_unsigned()
            self.room = [(room >> cu) & 1 for cu in range(N_CU)]
            if dut.err_valid.value == 1:
                self.err_events.append((dut.err_cause.value.to_unsigned(), dut.err_addr.value.to_unsigned()))
            credit = 0
            for cu in range(N_CU):
                if self.credit_due[cu] and self.credit_due[cu][0] <= self.cycle:
                    self.credit_due[cu].pop(0)
                    self.occupancy[cu] -= 1
                    credit |= 1 << cu
            if dut.rsp_valid.value == 1:
                self.response(unpack(RSP_FIELDS, dut.rsp_bits.value.to_unsigned()))
            await RisingEdge(dut.clk)
            dut.rsp_credit.value = credit

    def response(self, rsp):
        cu = rsp["dst"]
        self.occupancy[cu] += 1
        assert self.occupancy[cu] <= XRSP_DEPTH, f"response queue {cu} overflow"
        due = max([self.cycle + random.randint(*self.credit_delay)] + self.credit_due[cu][-1:]) + 0
        self.credit_due[cu].append(due)
        key = (rsp["warp"], rsp["tag"])
        assert key in self.outstanding, f"response without a request {key}"
        expect = self.outstanding[key]
        req = expect["req"]
        assert rsp["op"] == req["op"], f"op {rsp['op']} for {req}"
        assert rsp["dst"] == req["src"], "response to the wrong tile"
        assert rsp["err"] == int(expect["err"]), f"err {rsp['err']} for {req} at line {req['laddr']:#x}"
        if req["op"] == OP_LOAD and not expect["err"]:
            halves = halves_of(req["sectors"])
            index = len(expect["beats"])
            assert rsp["half"] == halves[index], f"half {rsp['half']} for {req}"
            assert rsp["last"] == int(index == len(halves) - 1)
            data = rsp["data"].to_bytes(64, "little")
            for sector in range(2):
                global_sector = 2 * rsp["half"] + sector
                if (req["sectors"] >> global_sector) & 1:
                    got = data[32 * sector:32 * sector + 32]
                    want = expect["data"][32 * global_sector:32 * global_sector + 32]
                    assert got == want, (f"load line {req['laddr']:#x} sector {global_sector}:"
                                         f"\n got  {got.hex()}\n want {want.hex()}")
            expect["beats"].append(rsp)
            done = rsp["last"] == 1
        else:
            assert rsp["last"] == 1, "single-beat response without last"
            done = True
        if done:
            del self.outstanding[key]
            self.completed += 1
            self.last_rsp_cycle = self.cycle

    async def drain(self, limit=20000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if not self.queue and not self.outstanding:
                return
        assert False, f"{len(self.outstanding)} requests never answered, {len(self.queue)} not sent"

    def dram_line(self, laddr):
        return bytes(self.ram.read(laddr * LINE, LINE))


def line(set_idx, tag):
    return laddr_of(0, set_idx, tag)


def plru_touch(bits, way):
    node = 0
    for level in range(3, -1, -1):
        bit = (way >> level) & 1
        bits = (bits & ~(1 << node)) | ((1 - bit) << node)
        node = 2 * node + 1 + bit
    return bits


def plru_pick(bits, cand):
    way = 0
    node = 0
    for level in range(3, -1, -1):
        group = [leaf for leaf in range(16) if leaf >> (level + 1) == way >> (level + 1)]
        right = any(cand >> leaf & 1 for leaf in group if leaf >> level & 1)
        left = any(cand >> leaf & 1 for leaf in group if not leaf >> level & 1)
        go_right = (bits >> node) & 1
        if go_right and not right:
            go_right = 0
        elif not go_right and not left:
            go_right = 1
        way |= go_right << level
        node = 2 * node + 1 + go_right
    return way


@cocotb.test()
async def test_hits_and_misses(dut):
    bench = Bench(dut)
    await bench.start()
    lines = [line(random.randrange(64), random.randrange(TAGS)) for _ in range(20)]
    for laddr in lines:
        bench.load(laddr, random.randrange(1, 16))
    await bench.drain()
    for laddr in lines:
        bench.load(laddr, 0xF)
    await bench.drain()


@cocotb.test()
async def test_merging(dut):
    bench = Bench(dut, latency=30)
    await bench.start()
    for tag in range(6):
        laddr = line(5, tag)
        for sector in (1, 3, 0, 2):
            bench.load(laddr, 1 << sector)
        bench.load(laddr, 0xF)
    await bench.drain()


@cocotb.test()
async def test_partial_store_then_read(dut):
    bench = Bench(dut, latency=10)
    await bench.start()
    for tag in range(8):
        laddr = line(9, tag)
        bench.store(laddr, 0x5, mask=(0x00FF00F0 << 0) | (0x0F0F << 64))
        bench.load(laddr, 0x1)
        bench.load(laddr, 0xF)
    # Two partial stores that together cover a sector make it full
    laddr = line(10, 3)
    bench.store(laddr, 0x2, mask=0x0000FFFF << 32)
    bench.store(laddr, 0x2, mask=0xFFFF0000 << 32)
    bench.load(laddr, 0x2)
    await bench.drain()


@cocotb.test()
async def test_dirty_eviction(dut):
    bench = Bench(dut)
    await bench.start()
    victims = [line(17, tag) for tag in range(4)]
    for laddr in victims:
        bench.store(laddr, 0xB)
    await bench.drain()
    # Sixteen more lines of the set push the dirty lines out
    for tag in range(4, 24):
        bench.load(line(17, tag), 0xF)
    await bench.drain()
    await ClockCycles(dut.clk, 100)
    for laddr in victims:
        base = laddr * LINE
        assert bench.dram_line(laddr) == bytes(bench.mem[base:base + LINE]), \
            f"write-back of line {laddr:#x} wrong"
    for laddr in victims:
        bench.load(laddr, 0xF)
    await bench.drain()


@cocotb.test()
async def test_victim_in_use(dut):
    """A store hits the only way not held by an MSHR and a miss follows it."""
    bench = Bench(dut)
    await bench.start()
    set_idx = 21
    bits = 0
    for tag in range(16):
        bench.load(line(set_idx, tag), 0xF)
        bits = plru_touch(bits, tag)
    await bench.drain()
    bench.latency = 300
    held = 0
    for tag in range(16, 31):
        way = plru_pick(bits, 0xFFFF & ~held)
        held |= 1 << way
        bits = plru_touch(bits, way)
        bench.load(line(set_idx, tag), 0x1)
    free_way = (0xFFFF & ~held).bit_length() - 1
    bench.store(line(set_idx, free_way), 0xF)
    bench.load(line(set_idx, 31), 0x1)
    bench.load(line(set_idx, 32), 0x1)
    await bench.drain(40000)
    bench.latency = 0
    for tag in (free_way, 31, 32):
        bench.load(line(set_idx, tag), 0xF)
    await bench.drain()


@cocotb.test()
async def test_read_errors(dut):
    bench = Bench(dut, latency=5)
    await bench.start()
    bad = line(33, 2)
    bench.err_sectors = {bad * 4 + 1, bad * 4 + 2}
    bench.load(bad, 0x1)
    bench.load(bad, 0x2)
    bench.load(bad, 0x4)
    bench.load(bad, 0x8)
    bench.load(bad, 0xF)
    await bench.drain()
    bench.load(bad, 0x2)
    bench.load(bad, 0x9)
    await bench.drain()
    await ClockCycles(dut.clk, 5)
    assert any(cause == 2 and addr == bad * LINE for cause, addr in bench.err_events), \
        f"no read error event: {bench.err_events}"


@cocotb.test()
async def test_atomic_error(dut):
    bench = Bench(dut)
    await bench.start()
    bench.atomic(line(3, 3))
    bench.load(line(3, 3), 0x1)
    bench.atomic(line(3, 4), src=2)
    await bench.drain()


@cocotb.test()
async def test_replay_pressure(dut):
    bench = Bench(dut, latency=60)
    await bench.start()
    for _ in range(600):
        laddr = line(random.randrange(64), random.randrange(TAGS))
        if random.random() < 0.2:
            bench.store(laddr, random.randrange(1, 16))
        else:
            bench.load(laddr, random.randrange(1, 16))
    await bench.drain(100000)


@cocotb.test()
async def test_random_mix(dut):
    bench = Bench(dut, latency=3)
    await bench.start()
    bench.credit_delay = (1, 12)
    hot = [line(random.choice([2, 40]), random.randrange(TAGS)) for _ in range(40)]
    for _ in range(3000):
        laddr = random.choice(hot)
        kind = random.random()
        if kind < 0.35:
            bench.store(laddr, random.randrange(1, 16))
        elif kind < 0.37:
            bench.atomic(laddr)
        else:
            bench.load(laddr, random.randrange(1, 16))
    await bench.drain(200000)
    await ClockCycles(dut.clk, 200)
    # Every line read back matches the model
    for laddr in hot:
        bench.load(laddr, 0xF)
    await bench.drain()


@cocotb.test()
async def test_hit_bandwidth(dut):
    bench = Bench(dut)
    await bench.start()
    bench.credit_delay = (1, 1)
    lines = [line(s, t) for s in range(64) for t in range(2)]
    for laddr in lines:
        bench.load(laddr, 0xF)
    await bench.drain()
    for sectors, count, budget in ((0xF, 400, 2.0), (0x1, 400, 1.0)):
        start_cycle = bench.cycle
        for index in range(count):
            bench.load(random.choice(lines), sectors, src=index % N_CU)
        await bench.drain()
        cycles = bench.last_rsp_cycle - start_cycle
        rate = cycles / count
        dut._log.info("loads with sectors %x: %.2f cycles each", sectors, rate)
        assert rate <= budget * 1.1, f"hit rate {rate:.2f} cycles per load, budget {budget}"
