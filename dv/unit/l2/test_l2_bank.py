"""Bank-level tests of rl_l2_bank against a byte model of memory."""

import logging
import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiBus, AxiRam

# The ALU's own model, written from the operation definitions
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "atom"))
from atom_model import (AOP_ADD, AOP_CAS, AOP_FADD16X2, AOP_FADD32, AOP_SMIN, AOP_UMAX, AOP_XOR,  # noqa: E402
                        atomic as atomic_new)
from sizes import package_sizes  # noqa: E402

SIZES = package_sizes()
# The RL_FORMAL sizes give a tile two response credits a bank, too few for the
# rates that the bandwidth, streaming and atomic-rate tests ask of the product,
# so those tests are skipped in that build
FEW_CREDITS = SIZES["XRSP_DEPTH"] < package_sizes("")["XRSP_DEPTH"]
N_CU = 4
N_BANKS = 2
XRSP_DEPTH = SIZES["XRSP_DEPTH"]
L2_SETS = SIZES["L2_SETS"]
SET_W = (L2_SETS - 1).bit_length()
MSHR_W = (SIZES["L1_MSHRS"] - 1).bit_length()
LINE = 128
SECTOR = 32
OP_LOAD, OP_STORE, OP_ATOMIC = 0, 1, 2
RAM_SIZE = 1 << 21
TAGS = RAM_SIZE // (LINE * 256)
ALLOC_SECTORS_LSB = 6
ALLOC_LADDR_LSB = 14

INT_AOPS = range(AOP_CAS + 1)
# Every operation in every size it has
ATOMIC_OPS = [(aop, asize) for aop in INT_AOPS for asize in (0, 1)] + [(AOP_FADD32, 0),
                                                                        (AOP_FADD16X2, 0)]
FP32_SPECIAL = [0x00000000, 0x80000000, 0x3F800000, 0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF,
                0x00000001, 0x807FFFFF, 0x00800000, 0x7F800000, 0xFF800000, 0x7FC00000,
                0x7FA00001, 0x33800000, 0x3F7FFFFF]
FP16_SPECIAL = [0x0000, 0x8000, 0x3C00, 0xBC00, 0x7BFF, 0x0001, 0x03FF, 0x0400, 0x7C00,
                0xFC00, 0x7E00, 0x7D01, 0x1400]

REQ_FIELDS = [("warp", 6), ("tag", 8), ("fill", 1), ("mshr", MSHR_W), ("epoch", 1),
              ("op", 3), ("aop", 4), ("asize", 1), ("scope", 2), ("sem", 2),
              ("laddr", 33), ("sectors", 4), ("src", 2), ("half", 1), ("last", 1),
              ("be", 64), ("data", 512)]
RSP_FIELDS = [("warp", 6), ("tag", 8), ("fill", 1), ("mshr", MSHR_W), ("epoch", 1),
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
    # A build with fewer sets folds the tests' set numbers into the sets it has
    laddr = (tag << (2 + SET_W)) | ((set_idx % L2_SETS) << 2)
    return laddr | (bank ^ bank_of(laddr))


def halves_of(sectors):
    return [half for half in range(2) if (sectors >> (2 * half)) & 3]


def random_operand(aop, asize):
    """Operand with a bias towards boundary values of its type."""
    if aop == AOP_FADD32:
        return random.choice(FP32_SPECIAL) if random.random() < 0.4 else random.getrandbits(32)
    if aop == AOP_FADD16X2:
        lanes = [random.choice(FP16_SPECIAL) if random.random() < 0.4 else random.getrandbits(16)
                 for _ in range(2)]
        return lanes[1] << 16 | lanes[0]
    bits = 64 if asize else 32
    return random.choice([0, 1, (1 << bits) - 1, 1 << (bits - 1), (1 << (bits - 1)) - 1,
                          random.getrandbits(bits), random.getrandbits(bits)])


def partial_mask(sectors):
    """Random byte mask over the given sectors with at least one byte missing in each."""
    mask = 0
    for sector in range(4):
        if (sectors >> sector) & 1:
            bits = random.getrandbits(32) | 1
            bits &= ~(1 << random.randrange(1, 32))
            mask |= bits << (32 * sector)
    return mask


class Port:
    """Request driver and response checker of one bank."""

    def __init__(self, bench, index):
        self.bench = bench
        self.index = index
        self.queue = []
        self.outstanding = {}
        self.room = [1] * N_CU
        self.occupancy = [0] * N_CU
        self.credit_due = [[] for _ in range(N_CU)]
        self.cap = None
        self.sending = False

    def signal(self, name):
        return getattr(self.bench.dut, f"bank{self.index}_{name}")

    async def driver(self):
        bench = self.bench
        clk = bench.dut.clk
        valid = self.signal("req_valid")
        bits = self.signal("req_bits")
        ready = self.signal("req_ready")
        current = None
        beats = []
        while True:
            free = self.cap is None or len(self.outstanding) < self.cap
            if current is None and free and self.queue and self.room[self.queue[0]["src"]]:
                current = self.queue.pop(0)
                self.sending = True
                current["warp"], current["tag"] = bench.new_id()
                beats = bench.beats_of(current)
            if current is not None:
                beat = beats[0]
                fields = dict(current, half=beat["half"], last=int(len(beats) == 1), be=beat["be"],
                              data=beat["data"])
                valid.value = 1
                bits.value = pack(REQ_FIELDS, fields)
            else:
                valid.value = 0
            await ReadOnly()
            fire = current is not None and ready.value == 1
            await RisingEdge(clk)
            if fire:
                beats.pop(0)
                if not beats:
                    bench.accept(self, current)
                    current = None
                    self.sending = False

    def sample(self):
        """Settled outputs of this cycle; returns the credit pulses for the next one."""
        bench = self.bench
        room = self.signal("rsp_room").value.to_unsigned()
        self.room = [(room >> cu) & 1 for cu in range(N_CU)]
        if self.signal("err_valid").value == 1:
            bench.err_events.append((self.signal("err_cause").value.to_unsigned(),
                                     self.signal("err_addr").value.to_unsigned()))
        credit = 0
        for cu in range(N_CU):
            if self.credit_due[cu] and self.credit_due[cu][0] <= bench.cycle:
                self.credit_due[cu].pop(0)
                self.occupancy[cu] -= 1
                credit |= 1 << cu
        if self.signal("rsp_valid").value == 1:
            self.response(unpack(RSP_FIELDS, self.signal("rsp_bits").value.to_unsigned()))
        return credit

    def response(self, rsp):
        bench = self.bench
        cu = rsp["dst"]
        self.occupancy[cu] += 1
        assert self.occupancy[cu] <= XRSP_DEPTH, f"bank {self.index} response queue {cu} overflow"
        due = max([bench.cycle + random.randint(*bench.credit_delay)] + self.credit_due[cu][-1:])
        self.credit_due[cu].append(due)
        key = (rsp["warp"], rsp["tag"])
        assert key in self.outstanding, f"bank {self.index}: response without a request {key}"
        expect = self.outstanding[key]
        req = expect["req"]
        assert rsp["op"] == req["op"], f"op {rsp['op']} for {req}"
        assert rsp["dst"] == req["src"], "response to the wrong tile"
        assert rsp["err"] == int(expect["err"]), f"err {rsp['err']} for {req} at line {req['laddr']:#x}"
        if expect.get("window") and req["op"] != OP_LOAD:
            # A window store or atomic answers only after its write response
            bench.wt_answered[self.index] += 1
            assert bench.wt_answered[self.index] <= bench.host_b[self.index], \
                f"bank {self.index}: window {req['op']} answered before its write response"
        if req["op"] == OP_ATOMIC and (not expect["err"] or "old" in expect):
            assert rsp["half"] == req["sector"] // 2, f"half {rsp['half']} for {req}"
            assert rsp["last"] == 1, "atomic response without last"
            size = 8 if req["asize"] else 4
            offset = (req["sector"] % 2) * SECTOR + 4 * req["word"]
            got = int.from_bytes(rsp["data"].to_bytes(64, "little")[offset:offset + size], "little")
            assert got == expect["old"], (f"atomic aop {req['aop']} line {req['laddr']:#x} sector "
                                          f"{req['sector']} word {req['word']}: old {got:#x}, "
                                          f"want {expect['old']:#x}")
            done = True
        elif req["op"] == OP_LOAD and not expect["err"]:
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
            bench.completed += 1
            bench.last_rsp_cycle = bench.cycle


class Bench:
    """Banks 0 and 1 with their DRAM port, a byte model of memory and an AXI log."""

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

        # Serial latency per burst, on top of the pipelined stage in the wrapper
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

        # Host memory behind each bank's host port; a line only ever goes to its own bank
        self.hosts = []
        self.host_latency = 0
        self.host_write_latency = 0
        self.host_err_lines = set()
        host_init = bytes(random.getrandbits(8) for _ in range(RAM_SIZE))
        for bank in range(N_BANKS):
            host = AxiRam(AxiBus.from_prefix(dut, f"host{bank}"), dut.clk, dut.rst_n,
                          reset_active_level=False, size=RAM_SIZE)
            for interface in (host.read_if, host.write_if):
                interface.log.setLevel(logging.ERROR)
            host.write(0, host_init)
            self.hook_host(host)
            self.hosts.append(host)
        self.window = None
        self.gen = 0
        self.host_reads = []
        self.host_b = [0] * N_BANKS
        self.wt_answered = [0] * N_BANKS
        self.wt_err_events = []
        self.sweep_done = [0] * N_BANKS
        self.ports = [Port(self, index) for index in range(N_BANKS)]
        self.next_id = 0
        self.credit_delay = (1, 4)
        self.cycle = 0
        self.accepted = 0
        self.completed = 0
        self.last_rsp_cycle = 0
        self.reads = []
        self.writes = []
        self.aw_queue = []
        self.w_beats = []
        self.r_beats = 0
        self.r_first = None
        self.r_last = None
        self.lines_in_flight = [0] * N_BANKS
        self.lines_at_r_last = [0] * N_BANKS
        self.count_lines = False
        self.store_evictions = 0
        self.fetches = {}
        self.atomic_cycles = [[] for _ in range(N_BANKS)]
        self.forwards = [0] * N_BANKS

    def hook_host(self, host):
        plain_read = host.read_if._read
        plain_write = host.write_if._write

        async def read(address, length):
            if self.host_latency and address % LINE == 0:
                await ClockCycles(self.dut.clk, self.host_latency)
            return await plain_read(address, length)

        async def write(address, data):
            if address // LINE in self.host_err_lines:
                raise IOError("injected write error")
            if self.host_write_latency and address % LINE == 0:
                await ClockCycles(self.dut.clk, self.host_write_latency)
            await plain_write(address, data)

        host.read_if._read = read
        host.write_if._write = write

    # Host window and generation
    def is_window(self, laddr):
        return self.window is not None and self.window[0] <= laddr <= self.window[1]

    def host_line(self, laddr):
        return bytes(self.hosts[bank_of(laddr)].read(laddr * LINE, LINE))

    def set_window(self, base, limit):
        """Open the window; the model takes the host's copy of its lines."""
        self.window = (base, limit)
        self.dut.win_base.value = base
        self.dut.win_limit.value = limit
        self.dut.win_enable.value = 1
        for laddr in range(base, limit + 1):
            if bank_of(laddr) < N_BANKS and laddr * LINE < RAM_SIZE:
                self.mem[laddr * LINE:(laddr + 1) * LINE] = self.host_line(laddr)

    def host_write(self, laddr, offset, data):
        """A write of the host itself, behind the L2."""
        self.hosts[bank_of(laddr)].write(laddr * LINE + offset, data)
        self.mem[laddr * LINE + offset:laddr * LINE + offset + len(data)] = data

    async def advance(self):
        self.gen = (self.gen + 1) % 16
        self.dut.gen.value = self.gen
        await RisingEdge(self.dut.clk)

    async def sweep(self, urgent=False, limit=5000):
        """One sweep of both banks; returns the cycles it took."""
        dut = self.dut
        done = list(self.sweep_done)
        dut.scrub_urgent.value = int(urgent)
        dut.sweep_start.value = 1
        await RisingEdge(dut.clk)
        dut.sweep_start.value = 0
        for cycles in range(limit):
            await RisingEdge(dut.clk)
            if all(now > before for now, before in zip(self.sweep_done, done)):
                dut.scrub_urgent.value = 0
                return cycles
        assert False, "sweep never finished"

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.mem_latency.value = 0
        dut.win_base.value = 0
        dut.win_limit.value = 0
        dut.win_enable.value = 0
        dut.win_hold.value = 0
        dut.gen.value = 0
        dut.sweep_start.value = 0
        dut.scrub_urgent.value = 0
        for port in self.ports:
            port.signal("req_valid").value = 0
            port.signal("req_bits").value = 0
            port.signal("rsp_credit").value = 0
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        for port in self.ports:
            cocotb.start_soon(port.driver())
        cocotb.start_soon(self.monitor())
        for _ in range(200):
            await RisingEdge(dut.clk)
            if all(port.signal("init_done").value == 1 for port in self.ports):
                return
        assert False, "init_done never rose"

    def set_mem_latency(self, cycles):
        self.dut.mem_latency.value = cycles

    # Requests
    def new_id(self):
        ident = self.next_id
        self.next_id = (self.next_id + 1) % (48 * 256)
        key = (ident // 256, ident % 256)
        assert all(key not in port.outstanding for port in self.ports), \
            "request id reused while outstanding"
        return key

    def port_of(self, laddr):
        bank = bank_of(laddr)
        assert bank < N_BANKS, f"line {laddr:#x} belongs to bank {bank}"
        return self.ports[bank]

    def load(self, laddr, sectors, src=None):
        self.port_of(laddr).queue.append(
            dict(op=OP_LOAD, laddr=laddr, sectors=sectors,
                 src=random.randrange(N_CU) if src is None else src))

    def store(self, laddr, sectors, mask=None, src=None):
        if mask is None:
            mask = 0
            for sector in range(4):
                if (sectors >> sector) & 1:
                    mask |= random.choice([(1 << 32) - 1, random.getrandbits(32) | 1]) << (32 * sector)
        data = bytes(random.getrandbits(8) for _ in range(LINE))
        self.port_of(laddr).queue.append(
            dict(op=OP_STORE, laddr=laddr, sectors=sectors, mask=mask, data=data,
                 src=random.randrange(N_CU) if src is None else src))

    def atomic(self, laddr, sector, word, aop, asize=0, operand=None, compare=None, src=None):
        """One atomic; the rest of its beat is noise the bank must ignore."""
        size = 8 if asize else 4
        operand = random_operand(aop, asize) if operand is None else operand
        compare = random_operand(aop, asize) if compare is None else compare
        data = bytearray(random.getrandbits(8) for _ in range(LINE))
        offset = sector * SECTOR + 4 * word
        other = (sector ^ 1) * SECTOR + 4 * word
        data[offset:offset + size] = operand.to_bytes(size, "little")
        data[other:other + size] = compare.to_bytes(size, "little")
        self.port_of(laddr).queue.append(
            dict(op=OP_ATOMIC, laddr=laddr, sectors=1 << sector, sector=sector, word=word,
                 aop=aop, asize=asize, operand=operand, compare=compare,
                 mask=((1 << size) - 1) << offset, data=bytes(data),
                 src=random.randrange(N_CU) if src is None else src))

    def random_atomic(self, laddr, src=None):
        aop, asize = random.choice(ATOMIC_OPS)
        self.atomic(laddr, random.randrange(4), random.randrange(8) & ~asize, aop, asize, src=src)

    def word(self, laddr, sector, word, asize=0):
        """Value of a word in the model, as of the last request accepted."""
        size = 8 if asize else 4
        address = laddr * LINE + sector * SECTOR + 4 * word
        return int.from_bytes(self.mem[address:address + size], "little")

    def beats_of(self, req):
        if req["op"] == OP_LOAD:
            return [dict(half=halves_of(req["sectors"])[0], be=0, data=0)]
        beats = []
        for half in halves_of(req["sectors"]):
            be = (req["mask"] >> (64 * half)) & ((1 << 64) - 1)
            data = int.from_bytes(req["data"][64 * half:64 * half + 64], "little")
            beats.append(dict(half=half, be=be, data=data))
        return beats

    def accept(self, port, req):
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
            expect["err"] = self.is_window(req["laddr"]) and req["laddr"] in self.host_err_lines
        else:
            # Atomics to one word are performed in the order the bank takes them
            expect["err"] = (req["laddr"] * 4 + req["sector"]) in self.err_sectors
            wt_err = self.is_window(req["laddr"]) and req["laddr"] in self.host_err_lines
            if not expect["err"]:
                size = 8 if req["asize"] else 4
                address = base + req["sector"] * SECTOR + 4 * req["word"]
                old = int.from_bytes(self.mem[address:address + size], "little")
                new = atomic_new(req["aop"], req["asize"], old, req["operand"], req["compare"])
                self.mem[address:address + size] = new.to_bytes(size, "little")
                expect["old"] = old
            expect["err"] = expect["err"] or wt_err
        expect["window"] = self.is_window(req["laddr"])
        port.outstanding[(req["warp"], req["tag"])] = expect
        self.accepted += 1

    # Responses, credits and the DRAM port, one cycle at a time
    async def monitor(self):
        dut = self.dut
        pipes = [dut.g_bank[index].u_bank.u_pipe for index in range(N_BANKS)]
        mshrs = [dut.g_bank[index].u_bank.u_mshr for index in range(N_BANKS)]
        while True:
            await ReadOnly()
            self.cycle += 1
            credits = [port.sample() for port in self.ports]
            self.sample_axi()
            self.sample_host()
            for index in range(N_BANKS):
                if self.ports[index].signal("atomic_done").value == 1:
                    self.atomic_cycles[index].append(self.cycle)
                atom = pipes[index].u_data.u_atom
                if atom.i_valid.value == 1 and atom.i_forward.value == 1:
                    self.forwards[index] += 1
                if self.r_first is not None and self.count_lines:
                    self.lines_in_flight[index] += bin(mshrs[index].u_table.valid.value.to_unsigned()).count("1")
                if pipes[index].o_alloc_valid.value == 1:
                    alloc = pipes[index].o_alloc.value.to_unsigned()
                    if (alloc >> ALLOC_SECTORS_LSB) & 0xF == 0:
                        self.store_evictions += 1
                    else:
                        laddr = alloc >> ALLOC_LADDR_LSB
                        self.fetches[laddr] = self.fetches.get(laddr, 0) + 1
            await RisingEdge(dut.clk)
            for port, credit in zip(self.ports, credits):
                port.signal("rsp_credit").value = credit

    def sample_axi(self):
        dut = self.dut
        if dut.axi_arvalid.value == 1 and dut.axi_arready.value == 1:
            self.reads.append((self.cycle, dut.axi_araddr.value.to_unsigned(),
                               dut.axi_arlen.value.to_unsigned()))
        if dut.axi_rvalid.value == 1 and dut.axi_rready.value == 1:
            self.r_beats += 1
            if self.r_first is None:
                self.r_first = self.cycle
            self.r_last = self.cycle
            self.lines_at_r_last = list(self.lines_in_flight)
        if dut.axi_awvalid.value == 1 and dut.axi_awready.value == 1:
            self.aw_queue.append(dut.axi_awaddr.value.to_unsigned())
        if dut.axi_wvalid.value == 1 and dut.axi_wready.value == 1:
            self.w_beats.append((dut.axi_wdata.value.to_unsigned(), dut.axi_wstrb.value.to_unsigned()))
        while self.aw_queue and len(self.w_beats) >= 4:
            strb = 0
            data = 0
            for beat in range(4):
                beat_data, beat_strb = self.w_beats.pop(0)
                strb |= beat_strb << (32 * beat)
                data |= beat_data << (256 * beat)
            self.writes.append(dict(laddr=self.aw_queue.pop(0) // LINE, strb=strb,
                                    data=data.to_bytes(LINE, "little")))

    def sample_host(self):
        dut = self.dut
        for bank in range(N_BANKS):
            if getattr(dut, f"host{bank}_arvalid").value == 1 and getattr(dut, f"host{bank}_arready").value == 1:
                self.host_reads.append((bank, getattr(dut, f"host{bank}_arid").value.to_unsigned(),
                                        getattr(dut, f"host{bank}_araddr").value.to_unsigned() // LINE))
            if getattr(dut, f"host{bank}_bvalid").value == 1 and getattr(dut, f"host{bank}_bready").value == 1:
                self.host_b[bank] += 1
            if getattr(dut, f"bank{bank}_wt_err_valid").value == 1:
                self.wt_err_events.append((bank, getattr(dut, f"bank{bank}_wt_err_cause").value.to_unsigned(),
                                           getattr(dut, f"bank{bank}_wt_err_addr").value.to_unsigned()))
            if getattr(dut, f"bank{bank}_sweep_done").value == 1:
                self.sweep_done[bank] += 1

    def lines_read(self):
        return {address // LINE for _, address, _ in self.reads}

    def idle(self):
        return all(not port.queue and not port.sending and not port.outstanding for port in self.ports)

    async def drain(self, limit=20000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if self.idle():
                return
        waiting = sum(len(port.outstanding) for port in self.ports)
        queued = sum(len(port.queue) for port in self.ports)
        assert False, f"{waiting} requests never answered, {queued} not sent"

    def dram_line(self, laddr):
        return bytes(self.ram.read(laddr * LINE, LINE))


def line(set_idx, tag):
    return laddr_of(0, set_idx, tag)


class SetModel:
    """Lines and victim choice of one set. The victim is the lowest invalid way, else the tree
    pseudo-LRU way, both among the ways that no MSHR holds. Every node of the tree points at its
    less recently used half and turns aside only when that half has no candidate, and a touch
    points every node on the way's path away from it."""

    WAYS = 16

    def __init__(self):
        self.lines = [None] * self.WAYS
        # Nodes, named by their first way and width, that point at their upper half
        self.upper = set()

    def touch(self, way):
        first, width = 0, self.WAYS
        while width > 1:
            half = width // 2
            node = (first, width)
            if way >= first + half:
                self.upper.discard(node)
                first += half
            else:
                self.upper.add(node)
            width = half

    def victim(self, held=()):
        candidates = [way for way in range(self.WAYS) if way not in held]
        invalid = [way for way in candidates if self.lines[way] is None]
        if invalid:
            return invalid[0]
        first, width = 0, self.WAYS
        while width > 1:
            half = width // 2
            upper = (first, width) in self.upper
            side = range(first + half, first + width) if upper else range(first, first + half)
            if not any(way in side for way in candidates):
                upper = not upper
            first += half if upper else 0
            width = half
        return first

    def install(self, laddr, held=()):
        """Places a line in the victim way and touches it; returns the way and the line it replaced."""
        way = self.victim(held)
        old = self.lines[way]
        self.lines[way] = laddr
        self.touch(way)
        return way, old

    def way_of(self, laddr):
        return self.lines.index(laddr)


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
    # Sixteen more lines of the set push the dirty lines out. With fewer
    # write-back entries than the product a dirty line can stay while a clean
    # one leaves, so there more lines follow until every dirty line has been
    # written back. At the product's sizes the first twenty must do it.
    first_tag = 4
    batches = 1 if SIZES["L2_WB"] >= package_sizes("")["L2_WB"] else 3
    for _ in range(batches):
        for tag in range(first_tag, first_tag + 20):
            bench.load(line(17, tag), 0xF)
        first_tag += 20
        await bench.drain()
        await ClockCycles(dut.clk, 100)
        if set(victims) <= {write["laddr"] for write in bench.writes}:
            break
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
    model = SetModel()
    for tag in range(16):
        bench.load(line(set_idx, tag), 0xF)
        model.install(line(set_idx, tag))
    await bench.drain()
    bench.latency = 300
    held = set()
    for tag in range(16, 31):
        way, _ = model.install(line(set_idx, tag), held)
        held.add(way)
        bench.load(line(set_idx, tag), 0x1)
    free_way = max(set(range(16)) - held)
    bench.store(line(set_idx, free_way), 0xF)
    bench.load(line(set_idx, 31), 0x1)
    bench.load(line(set_idx, 32), 0x1)
    await bench.drain(40000)
    bench.latency = 0
    for tag in (free_way, 31, 32):
        bench.load(line(set_idx, tag), 0xF)
    await bench.drain()


@cocotb.test()
async def test_victim_miss_outstanding(dut):
    """Misses to a full set of dirty lines while the set's earlier misses wait for their fills.
    Each victim must be the one the set model picks, which the write-backs show."""
    bench = Bench(dut)
    await bench.start()
    # Six sets that stay apart at the layout sizes, which have 16
    for round_index, set_idx in enumerate((4, 9, 14, 3, 8, 13)):
        # One store at a time, because a store that replays can touch its way after younger ones
        model = SetModel()
        for tag in range(16):
            bench.store(line(set_idx, tag), 0xF)
            model.install(line(set_idx, tag))
            await bench.drain()
        # Round 0 leaves every node pointing at its lower half: the first miss takes way 0 and
        # the second way 8. Later rounds stir the order with store hits first.
        if round_index:
            for _ in range(random.randrange(4, 24)):
                laddr = line(set_idx, random.randrange(16))
                bench.store(laddr, random.randrange(1, 16))
                model.touch(model.way_of(laddr))
                await bench.drain()
        await ClockCycles(dut.clk, 20)

        # Long fills keep every miss of the round outstanding until the last has been decided
        bench.set_mem_latency(250)
        writes = len(bench.writes)
        beats = bench.r_beats
        held = set()
        evicted = []
        misses = 2 if round_index == 0 else random.randint(2, min(3, SIZES["L2_WB"]))
        for tag in range(16, 16 + misses):
            laddr = line(set_idx, tag)
            way, old = model.install(laddr, held)
            held.add(way)
            evicted.append(old)
            if (round_index + tag) % 2:
                bench.random_atomic(laddr)
            else:
                bench.load(laddr, random.randrange(1, 16))
            await ClockCycles(dut.clk, 30)
        assert bench.r_beats == beats, "a fill returned before the last miss of the round was sent"
        await bench.drain(40000)
        bench.set_mem_latency(0)
        await ClockCycles(dut.clk, 200)
        written = [write["laddr"] for write in bench.writes[writes:]]
        ways = [model.way_of(line(set_idx, tag)) for tag in range(16, 16 + misses)]
        assert sorted(written) == sorted(evicted), (
            f"set {set_idx}: the misses should take ways {ways} and write back "
            f"{[hex(laddr) for laddr in evicted]}, the bank wrote back {[hex(laddr) for laddr in written]}")


@cocotb.test()
async def test_set_thrash(dut):
    """More misses to one set than it has ways, all waiting together."""
    bench = Bench(dut, latency=20)
    await bench.start()
    lines = [line(7, tag) for tag in range(32)]
    for count in (17, 20, 24, 32):
        bench.fetches.clear()
        for laddr in lines[:count]:
            bench.load(laddr, random.randrange(1, 16))
        await bench.drain()
        # A filled line stays until its own load has replayed, so no line is fetched twice
        assert max(bench.fetches.values()) == 1, f"refetched lines {bench.fetches}"
    for _ in range(200):
        laddr = random.choice(lines)
        if random.random() < 0.3:
            bench.store(laddr, random.randrange(1, 16))
        else:
            bench.load(laddr, random.randrange(1, 16))
    await bench.drain(100000)
    for laddr in lines:
        bench.load(laddr, 0xF)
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


def distinct_lines(count, sets=range(64)):
    lines = set()
    while len(lines) < count:
        lines.add(line(random.choice(sets), random.randrange(TAGS)))
    return list(lines)


def cas_compare(bench, laddr, sector, word, asize, value=None):
    """Compare value for a CAS that succeeds about half the time."""
    current = bench.word(laddr, sector, word, asize) if value is None else value
    return current if random.random() < 0.5 else current ^ (1 << random.randrange(32))


@cocotb.test()
async def test_atomic_ops(dut):
    """Every operation in both sizes on cold, warm and partly valid lines."""
    bench = Bench(dut, latency=5)
    await bench.start()
    for rounds in range(8):
        lines = distinct_lines(len(ATOMIC_OPS))
        if rounds % 4 == 1:
            # Warm: the whole line is present
            for laddr in lines:
                bench.load(laddr, 0xF)
        elif rounds % 4 == 2:
            # Partly valid: one random sector present
            for laddr in lines:
                bench.load(laddr, 1 << random.randrange(4))
        await bench.drain()
        for laddr, (aop, asize) in zip(lines, ATOMIC_OPS):
            sector = random.randrange(4)
            word = random.randrange(8) & ~asize
            compare = cas_compare(bench, laddr, sector, word, asize) if aop == AOP_CAS else None
            bench.atomic(laddr, sector, word, aop, asize, compare=compare)
        await bench.drain()
        for laddr in lines:
            bench.load(laddr, 0xF)
        await bench.drain()
    assert sum(len(cycles) for cycles in bench.atomic_cycles) == 8 * len(ATOMIC_OPS)


@cocotb.test(skip=FEW_CREDITS)
async def test_atomic_chain(dut):
    """Back-to-back atomics to one word take the result register, not the array."""
    bench = Bench(dut)
    await bench.start()
    bench.credit_delay = (1, 1)
    lines = distinct_lines(len(ATOMIC_OPS))
    for laddr in lines:
        bench.load(laddr, 0xF)
    await bench.drain()
    for laddr, (aop, asize) in zip(lines, ATOMIC_OPS):
        sector = random.randrange(4)
        word = random.randrange(8) & ~asize
        value = bench.word(laddr, sector, word, asize)
        for index in range(32):
            operand = random_operand(aop, asize)
            compare = cas_compare(bench, laddr, sector, word, asize, value)
            bench.atomic(laddr, sector, word, aop, asize, operand, compare, src=index % N_CU)
            value = atomic_new(aop, asize, value, operand, compare)
    await bench.drain()
    dut._log.info("%d of %d atomics forwarded", bench.forwards[0], len(bench.atomic_cycles[0]))
    assert bench.forwards[0] >= 0.9 * 31 * len(ATOMIC_OPS), f"only {bench.forwards[0]} forwarded"
    for laddr in lines:
        bench.load(laddr, 0xF)
    await bench.drain()


@cocotb.test()
async def test_atomic_mixed_words(dut):
    """Other words and other sizes in one sector never take a forwarded result."""
    bench = Bench(dut)
    await bench.start()
    bench.credit_delay = (1, 1)
    patterns = [
        [(0, 0), (1, 0), (0, 0)],
        [(2, 0), (2, 1)],
        [(3, 0), (2, 1), (3, 0)],
        [(4, 1), (5, 0), (4, 1), (4, 0)],
        [(6, 1), (6, 1), (7, 0), (6, 1)],
    ]
    for _ in range(6):
        lines = distinct_lines(len(patterns))
        for laddr in lines:
            bench.load(laddr, 0xF)
        await bench.drain()
        for laddr, pattern in zip(lines, patterns):
            sector = random.randrange(4)
            for word, asize in pattern:
                ops = [op for op in ATOMIC_OPS if op[1] == asize]
                aop = random.choice(ops)[0]
                bench.atomic(laddr, sector, word, aop, asize)
            # One more on the other sector of the half
            bench.atomic(laddr, sector ^ 1, pattern[0][0], AOP_ADD, pattern[0][1])
        await bench.drain()
        for laddr in lines:
            bench.load(laddr, 0xF)
        await bench.drain()


@cocotb.test()
async def test_atomic_partial_sector(dut):
    """Invalid and partly valid sectors are fetched and merged before the atomic."""
    bench = Bench(dut, latency=10)
    await bench.start()
    for _ in range(6):
        invalid, partial, cold, split = distinct_lines(4)
        bench.load(invalid, 0x1)
        # Bytes 1 and 2 of word 3 of sector 1, plus a few others of the sector
        bench.store(partial, 0x2, mask=(0x0000_6000 | 0x00F0_0003) << 32)
        await bench.drain()
        bench.atomic(invalid, 2, 5, AOP_ADD, 0)
        bench.atomic(partial, 1, 3, AOP_FADD32)
        bench.atomic(partial, 1, 2, AOP_CAS, 1, compare=bench.word(partial, 1, 2, 1))
        bench.atomic(cold, 3, 0, AOP_XOR, 1)
        # Two sectors of one missing line: the second merges into the first's fetch
        bench.atomic(split, 0, 1, AOP_UMAX)
        bench.atomic(split, 3, 6, AOP_SMIN, 1)
        await bench.drain()
        for laddr in (invalid, partial, cold, split):
            bench.load(laddr, 0xF)
        await bench.drain()


@cocotb.test()
async def test_atomic_store_between(dut):
    """A store between two atomics to one sector is seen by the second one."""
    bench = Bench(dut)
    await bench.start()
    bench.credit_delay = (1, 1)
    for _ in range(30):
        laddr = line(random.randrange(64), random.randrange(TAGS))
        bench.load(laddr, 0xF)
        await bench.drain()
        sector = random.randrange(4)
        word = random.randrange(4) * 2
        aop, asize = random.choice(ATOMIC_OPS)
        word_mask = ((1 << (8 if asize else 4)) - 1) << (sector * SECTOR + 4 * word)
        choice = random.randrange(3)
        if choice == 0:
            mask = word_mask
        elif choice == 1:
            mask = (random.getrandbits(SECTOR) << (sector * SECTOR)) & ~word_mask
        else:
            mask = partial_mask(1 << sector)
        bench.atomic(laddr, sector, word, aop, asize)
        bench.store(laddr, 1 << sector, mask=mask | (1 << (sector * SECTOR)))
        bench.atomic(laddr, sector, word, aop, asize)
        bench.atomic(laddr, sector, word, aop, asize)
        await bench.drain()
        bench.load(laddr, 0xF)
        await bench.drain()


@cocotb.test()
async def test_atomic_dirty_evict_cas(dut):
    """CAS on dirty partial sectors whose lines are being evicted or refetched."""
    bench = Bench(dut)
    await bench.start()
    set_idx = 30
    lines = [line(set_idx, tag) for tag in range(40)]

    # Sixteen dirty partial lines, way w holding tag w; sector 1 of each is partial
    model = SetModel()
    for laddr in lines[:16]:
        bench.store(laddr, 0x2, mask=partial_mask(0x2))
        model.install(laddr)
    await bench.drain()

    bench.latency = 40
    victim = model.victim()
    others = [way for way in range(16) if way != victim][:4]
    # The load evicts the pseudo-LRU line while a CAS right behind it needs its
    # partial sector; more CAS to partial sectors of lines that stay
    bench.load(lines[16], 0xF)
    for way in [victim] + others:
        word = random.randrange(8)
        bench.atomic(lines[way], 1, word, AOP_CAS, 0,
                     compare=cas_compare(bench, lines[way], 1, word, 0))
    for laddr in lines[17:24]:
        bench.load(laddr, random.randrange(1, 16))
    await bench.drain(40000)
    assert len(bench.writes) >= 1, "the dirty victim was not written back"
    assert bench.writes[0]["laddr"] == lines[victim], "another line left first"

    # Push every line out and compare the DRAM image
    bench.latency = 0
    for laddr in lines[24:40]:
        bench.load(laddr, 0xF)
    await bench.drain()
    await ClockCycles(dut.clk, 300)
    for laddr in lines[:16]:
        base = laddr * LINE
        assert bench.dram_line(laddr) == bytes(bench.mem[base:base + LINE]), \
            f"line {laddr:#x} wrong in DRAM after the CAS and its write-back"
    for laddr in lines[:24]:
        bench.load(laddr, 0xF)
    await bench.drain()


@cocotb.test()
async def test_atomic_hot_mix(dut):
    """Atomics crowding a few words, with loads, stores and evictions on their lines."""
    bench = Bench(dut, latency=15)
    await bench.start()
    bench.credit_delay = (1, 6)
    hot = [line(40, tag) for tag in range(3)] + [line(41, 7)]
    words = [(laddr, random.randrange(4), 2 * random.randrange(4)) for laddr in hot for _ in range(2)]
    for _ in range(4000):
        kind = random.random()
        if kind < 0.7:
            laddr, sector, word = random.choice(words[:3]) if random.random() < 0.7 else random.choice(words)
            aop, asize = random.choice(ATOMIC_OPS)
            bench.atomic(laddr, sector, word + random.randrange(2) * (1 - asize), aop, asize)
        elif kind < 0.85:
            laddr = random.choice(hot)
            sectors = random.randrange(1, 16)
            bench.store(laddr, sectors, mask=partial_mask(sectors) if random.random() < 0.5 else None)
        elif kind < 0.97:
            bench.load(random.choice(hot), random.randrange(1, 16))
        else:
            # Misses to the same sets push the hot lines out now and then
            bench.load(line(random.choice([40, 41]), random.randrange(8, TAGS)), 0xF)
    await bench.drain(100000)
    for laddr in hot:
        bench.load(laddr, 0xF)
    await bench.drain()


@cocotb.test(skip=FEW_CREDITS)
async def test_atomic_throughput(dut):
    """FP32 adds to one address from four tiles, one request a cycle."""
    bench = Bench(dut, latency=20)
    await bench.start()
    bench.credit_delay = (1, 1)
    laddr = line(12, 5)
    count = 1500
    skip = 100
    # Cold start: the first atomic fetches the line and the next ones queue
    for index in range(count):
        operand = random.choice([0x3F800000, 0x40000000, 0xBF000000, random.getrandbits(32)])
        bench.atomic(laddr, 1, 5, AOP_FADD32, 0, operand, src=index % N_CU)
    await bench.drain()
    cycles = bench.atomic_cycles[0]
    assert len(cycles) == count, f"{len(cycles)} atomics counted, {count} answered"
    window = cycles[-1] - cycles[skip] + 1
    rate = (count - skip) / window
    dut._log.info("same-address FP32 adds: %.3f atomics per cycle over %d cycles", rate, window)
    assert rate >= 0.9, f"{rate:.3f} atomics per cycle, need 0.9"
    bench.load(laddr, 0xF)
    await bench.drain()


@cocotb.test()
async def test_fill_behind_atomics(dut):
    """A miss whose fill and replay read the column that a stream of same-word atomics writes
    every cycle is answered while the stream is still running."""
    bench = Bench(dut, latency=20)
    await bench.start()
    bench.credit_delay = (1, 1)
    hot = line(12, 5)
    cold = line(30, 7)
    bench.load(hot, 0xF)
    await bench.drain()
    count = 1200
    bench.load(cold, 0x2, src=0)
    for index in range(count):
        bench.atomic(hot, 1, 5, AOP_ADD, 0, random.getrandbits(32), src=index % N_CU)
    port = bench.ports[0]
    start = bench.cycle
    answered = None
    seen = False
    while answered is None:
        await RisingEdge(dut.clk)
        waiting = any(expect["req"]["laddr"] == cold for expect in port.outstanding.values())
        seen = seen or waiting
        if seen and not waiting:
            answered = bench.cycle - start
        assert bench.cycle - start < 20000, "load behind the atomic stream never answered"
    atomics_done = len(bench.atomic_cycles[0])
    dut._log.info("load answered after %d cycles, %d of %d atomics done by then", answered, atomics_done, count)
    await bench.drain()
    assert answered <= 300, f"load answered after {answered} cycles behind {count} atomics"
    assert atomics_done < count // 2, "atomic stream ended before the load was answered"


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
        elif kind < 0.45:
            bench.random_atomic(laddr)
        else:
            bench.load(laddr, random.randrange(1, 16))
    await bench.drain(200000)
    await ClockCycles(dut.clk, 200)
    # Every line read back matches the model
    for laddr in hot:
        bench.load(laddr, 0xF)
    await bench.drain()


@cocotb.test(skip=FEW_CREDITS)
async def test_hit_bandwidth(dut):
    bench = Bench(dut)
    await bench.start()
    bench.credit_delay = (1, 1)
    lines = [line(s, t) for s in range(L2_SETS) for t in range(128 // L2_SETS)]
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


@cocotb.test()
async def test_store_dirty_victim(dut):
    """Stores that can only evict dirty lines write at once, without a fetch."""
    bench = Bench(dut)
    await bench.start()
    set_idx = 45
    lines = [line(set_idx, tag) for tag in range(25)]
    masks = {}

    def partial_store(laddr):
        sectors = random.randrange(1, 16)
        masks[laddr] = partial_mask(sectors)
        bench.store(laddr, sectors, mask=masks[laddr])

    async def written_back(count):
        for _ in range(2000):
            await RisingEdge(dut.clk)
            if len(bench.writes) >= count:
                await ClockCycles(dut.clk, 20)
                return
        assert False, f"{len(bench.writes)} of {count} write-backs seen"

    def check_writes(count):
        assert len(bench.writes) == count, f"{len(bench.writes)} write-backs, expected {count}"
        victims = [write["laddr"] for write in bench.writes]
        assert len(set(victims)) == count, f"a line written back twice: {victims}"
        for write in bench.writes:
            laddr = write["laddr"]
            assert laddr in masks, f"write-back of line {laddr:#x} that was never stored"
            assert write["strb"] == masks[laddr], f"line {laddr:#x}: strobes differ from its stores"
            base = laddr * LINE
            assert bench.dram_line(laddr) == bytes(bench.mem[base:base + LINE]), \
                f"line {laddr:#x}: DRAM image wrong after write-back"
        assert not bench.reads, f"read bursts {bench.reads} for stores"

    # Sixteen dirty partial lines fill the set, way w holding tag w
    model = SetModel()
    for laddr in lines[:16]:
        partial_store(laddr)
        model.install(laddr)
    await bench.drain()

    # A seventeenth store evicts the pseudo-LRU way
    partial_store(lines[16])
    await bench.drain()
    await written_back(1)
    check_writes(1)
    victim = model.lines[model.victim()]
    assert bench.writes[0]["laddr"] == victim, f"victim {bench.writes[0]['laddr']:#x}, not {victim:#x}"
    assert bench.store_evictions == 1, bench.store_evictions

    # Eight more back to back, with only four write-back entries
    for laddr in lines[17:]:
        partial_store(laddr)
    await bench.drain()
    await written_back(9)
    check_writes(9)
    assert bench.store_evictions == 9, bench.store_evictions

    # Every line reads back its stored bytes over the DRAM image
    for laddr in lines:
        bench.load(laddr, 0xF)
    await bench.drain()


@cocotb.test()
async def test_store_evict_mix(dut):
    """Partial stores and loads on 24 lines of one set keep every victim dirty."""
    bench = Bench(dut, latency=20)
    await bench.start()
    bench.credit_delay = (1, 8)
    hot = [line(50, tag) for tag in range(24)]
    for _ in range(2000):
        laddr = random.choice(hot)
        sectors = random.randrange(1, 16)
        if random.random() < 0.6:
            bench.store(laddr, sectors, mask=partial_mask(sectors))
        else:
            bench.load(laddr, sectors)
    await bench.drain(200000)
    await ClockCycles(dut.clk, 200)
    for laddr in hot:
        bench.load(laddr, 0xF)
    await bench.drain()
    dut._log.info("%d store evictions, %d write-backs", bench.store_evictions, len(bench.writes))
    assert bench.store_evictions > 100, bench.store_evictions


async def stream_lines(bench, first, cap):
    """Four-sector loads to every line of banks 0 and 1 in a 256 KiB range.

    Returns the R data-busy fraction and the lines held in each bank's MSHR
    file, both from the first R beat to the last.
    """
    count = (256 << 10) // LINE
    for index, laddr in enumerate(range(first, first + count)):
        if bank_of(laddr) < N_BANKS:
            bench.load(laddr, 0xF, src=index % N_CU)
    for port in bench.ports:
        port.cap = cap
    bench.r_beats = 0
    bench.r_first = None
    bench.lines_in_flight = [0] * N_BANKS
    bench.count_lines = True
    await bench.drain(100000)
    bench.count_lines = False
    for port in bench.ports:
        port.cap = None
    window = bench.r_last - bench.r_first + 1
    busy = bench.r_beats / window
    lines = [total / window for total in bench.lines_at_r_last]
    return busy, lines


# Floors of lines in flight per bank and of R data busy. The layout sizes keep too few lines in
# flight to cover a 200-cycle memory, so that build is held to the figures it measured (9.4 lines
# and 0.334 in both runs) rather than to the product's.
STREAM_FLOORS = {
    "": dict(lines=23, busy=0.85),
    "RL_LAYOUT": dict(lines=9, busy=0.33),
}


@cocotb.test(skip=FEW_CREDITS)
async def test_stream(dut):
    """Both banks of one DRAM port stream misses from a 200-cycle pipelined memory."""
    size_set = os.environ.get("RL_SIZE", "")
    assert size_set in STREAM_FLOORS, f"no streaming floors for size set {size_set!r}"
    floors = STREAM_FLOORS[size_set]
    bench = Bench(dut)
    bench.credit_delay = (1, 2)
    await bench.start()
    bench.set_mem_latency(200)
    size = (256 << 10) // LINE

    # As many loads as the banks take, then 25 a bank, which keeps about 23
    # lines in each MSHR file because two loads sit in the pipeline
    busy_open, lines_open = await stream_lines(bench, 0, None)
    busy_capped, lines_capped = await stream_lines(bench, size, 25)
    dut._log.info("R data busy %.3f with %.1f/%.1f lines in flight, %.3f with %.1f/%.1f",
                  busy_open, *lines_open, busy_capped, *lines_capped)
    assert min(lines_open) >= floors["lines"], f"only {lines_open} lines in flight"
    assert busy_open >= floors["busy"], f"R data busy {busy_open:.3f}"
    assert busy_capped >= floors["busy"], f"R data busy {busy_capped:.3f} with {lines_capped} lines in flight"


# Host window, generations and scrubber
WINDOW_TAG = 40


def window_range(first_tag=WINDOW_TAG, tags=4):
    return first_tag << (2 + SET_W), ((first_tag + tags) << (2 + SET_W)) - 1


def window_line(set_idx, tag_offset, bank=None):
    bank = random.randrange(N_BANKS) if bank is None else bank
    return laddr_of(bank, set_idx, WINDOW_TAG + tag_offset)


def host_fetches(bench, laddr):
    return sum(1 for _, _, address in bench.host_reads if address == laddr)


async def settle(bench, cycles=300):
    """Lets write-throughs reach the host after the last response."""
    await ClockCycles(bench.dut.clk, cycles)


@cocotb.test()
async def test_window_fetch(dut):
    """Window lines come from the host port with their bank's read IDs, others from DRAM."""
    bench = Bench(dut, latency=5)
    bench.host_latency = 20
    await bench.start()
    bench.set_window(*window_range())
    lines = list({window_line(random.randrange(64), random.randrange(4)) for _ in range(24)})
    dram_lines = [laddr_of(random.randrange(N_BANKS), random.randrange(64), random.randrange(WINDOW_TAG))
                  for _ in range(8)]
    for laddr in lines + dram_lines:
        bench.load(laddr, random.randrange(1, 16))
    await bench.drain()
    for laddr in lines:
        bench.load(laddr, 0xF)
    await bench.drain()
    assert not set(lines) & bench.lines_read(), "window line read from DRAM"
    for laddr in lines:
        assert host_fetches(bench, laddr) >= 1, f"window line {laddr:#x} never fetched from the host"
    for bank, ident, laddr in bench.host_reads:
        assert ident >> 5 == bank and bank_of(laddr) == bank, f"host read ID {ident:#x} of bank {bank}"
    assert not {laddr for _, _, laddr in bench.host_reads} & set(dram_lines), "DRAM line read from the host"


@cocotb.test()
async def test_window_write_through(dut):
    """Window stores reach the host in order and answer after their write response."""
    bench = Bench(dut, latency=5)
    bench.host_latency = 10
    await bench.start()
    bench.set_window(*window_range())
    lines = list({window_line(random.randrange(64), random.randrange(4)) for _ in range(12)})
    for _ in range(60):
        laddr = random.choice(lines)
        if random.random() < 0.6:
            bench.store(laddr, random.randrange(1, 16))
        else:
            bench.load(laddr, random.randrange(1, 16))
    await bench.drain()
    await settle(bench)
    for laddr in lines:
        base = laddr * LINE
        assert bench.host_line(laddr) == bytes(bench.mem[base:base + LINE]), \
            f"host copy of window line {laddr:#x} wrong"
    assert not bench.writes, "window store written to DRAM"


@cocotb.test()
async def test_window_write_error(dut):
    """An error write response comes back on the store and is reported as HOST_WRITE."""
    bench = Bench(dut)
    await bench.start()
    bench.set_window(*window_range())
    bad = window_line(7, 1, bank=1)
    good = window_line(8, 1, bank=1)
    bench.host_err_lines.add(bad)
    bench.store(good, 0x3)
    bench.store(bad, 0x1)
    bench.store(good, 0x4)
    await bench.drain()
    await settle(bench, 50)
    assert (1, 5, bad << 7) in bench.wt_err_events, f"no HOST_WRITE event: {bench.wt_err_events}"
    # The L2 keeps the bytes the failed store wrote
    bench.load(bad, 0xF)
    await bench.drain()


@cocotb.test()
async def test_window_atomics(dut):
    """Window atomics return their old value once written through."""
    bench = Bench(dut, latency=5)
    bench.host_latency = 10
    await bench.start()
    bench.set_window(*window_range())
    lines = list({window_line(random.randrange(64), random.randrange(4)) for _ in range(6)})
    for _ in range(80):
        laddr = random.choice(lines)
        choice = random.random()
        if choice < 0.5:
            bench.random_atomic(laddr)
        elif choice < 0.7:
            bench.atomic(laddr, 2, 4, AOP_ADD, src=random.randrange(N_CU))
        elif choice < 0.85:
            bench.store(laddr, random.randrange(1, 16))
        else:
            bench.load(laddr, random.randrange(1, 16))
    await bench.drain()
    await settle(bench)
    for laddr in lines:
        base = laddr * LINE
        assert bench.host_line(laddr) == bytes(bench.mem[base:base + LINE]), \
            f"host copy of window line {laddr:#x} wrong"


@cocotb.test()
async def test_generation_refetch(dut):
    """After an advance a stale line is fetched again and keeps no byte of its old copy."""
    bench = Bench(dut)
    bench.host_latency = 10
    await bench.start()
    bench.set_window(*window_range())
    lines = [window_line(set_idx, set_idx % 4) for set_idx in range(0, 64, 5)]
    for laddr in lines:
        # Bytes written by a partial store, then one sector fetched
        bench.store(laddr, 0x5, mask=(0x00FF00F0 << 0) | (0x0F0F << 64))
        bench.load(laddr, 0x2)
    await bench.drain()
    await settle(bench, 100)
    fetched = {laddr: host_fetches(bench, laddr) for laddr in lines}
    # The host rewrites every line behind the L2
    for laddr in lines:
        bench.host_write(laddr, 0, bytes(random.getrandbits(8) for _ in range(LINE)))
    await bench.advance()
    for laddr in lines:
        bench.load(laddr, 0xF)
    await bench.drain()
    for laddr in lines:
        assert host_fetches(bench, laddr) > fetched[laddr], f"stale line {laddr:#x} not fetched again"


@cocotb.test()
async def test_served_once(dut):
    """A load waiting on a host fetch during an advance is served from it, once."""
    bench = Bench(dut)
    bench.host_latency = 120
    await bench.start()
    bench.set_window(*window_range())
    laddr = window_line(12, 2, bank=0)
    bench.load(laddr, 0xF)
    bench.load(laddr, 0x3)
    await ClockCycles(dut.clk, 30)
    await bench.advance()
    await bench.drain()
    assert host_fetches(bench, laddr) == 1, "load waiting across the advance fetched again"
    # A later load finds the line stale
    bench.load(laddr, 0xF)
    await bench.drain()
    assert host_fetches(bench, laddr) == 2, "stale line served without a fetch"

    # A polling loop across repeated advances always completes
    for _ in range(6):
        bench.load(laddr, 0xF)
        await ClockCycles(dut.clk, 60)
        await bench.advance()
    await bench.drain()


@cocotb.test()
async def test_window_mismatch(dut):
    """A dirty DRAM line that falls into the window is written back, then fetched from the host."""
    bench = Bench(dut)
    await bench.start()
    lines = [window_line(set_idx, 0) for set_idx in (3, 9, 27)]
    for laddr in lines:
        bench.store(laddr, 0x6)
    await bench.drain()
    dirty = {laddr: bytes(bench.mem[laddr * LINE:(laddr + 1) * LINE]) for laddr in lines}
    bench.set_window(*window_range())
    for laddr in lines:
        bench.load(laddr, 0xF)
    await bench.drain()
    await settle(bench, 100)
    for laddr in lines:
        assert bench.dram_line(laddr) == dirty[laddr], f"dirty line {laddr:#x} not written back"
        assert host_fetches(bench, laddr) == 1, f"line {laddr:#x} not fetched from the host"

    # And back: clean window lines leave without a write to the host
    bench.dut.win_enable.value = 0
    bench.window = None
    for laddr in lines:
        bench.mem[laddr * LINE:(laddr + 1) * LINE] = bench.dram_line(laddr)
        bench.load(laddr, 0xF)
    await bench.drain()
    assert bench.host_b == [0] * N_BANKS, "clean window line written to the host"


@cocotb.test()
async def test_scrub_clears_stale(dut):
    """A sweep clears stale window lines, so a generation value can be used again."""
    bench = Bench(dut)
    await bench.start()
    bench.set_window(*window_range())
    lines = list({window_line(random.randrange(64), random.randrange(4)) for _ in range(40)})
    for laddr in lines:
        bench.load(laddr, 0xF)
    await bench.drain()
    await bench.advance()
    cycles = await bench.sweep()
    dut._log.info("idle sweep took %d cycles", cycles)
    # Value 0 comes back; every line cached under it must be gone
    for laddr in lines:
        bench.host_write(laddr, 0, bytes(random.getrandbits(8) for _ in range(LINE)))
    bench.gen = 15
    await bench.advance()
    for laddr in lines:
        bench.load(laddr, 0xF)
    await bench.drain()


@cocotb.test()
async def test_scrub_urgent_busy_bank(dut):
    """An urgent sweep finishes within a few hundred cycles while atomics keep the bank busy."""
    bench = Bench(dut)
    bench.credit_delay = (1, 1)
    await bench.start()
    hot = [line(5, 3), laddr_of(1, 6, 4)]
    for _ in range(400):
        for laddr in hot:
            bench.atomic(laddr, 1, 2, AOP_ADD)
            bench.load(laddr, 0x2)
    await ClockCycles(dut.clk, 200)
    cycles = await bench.sweep(urgent=True)
    dut._log.info("urgent sweep took %d cycles", cycles)
    assert cycles <= 300, f"urgent sweep took {cycles} cycles"
    await bench.drain(100000)


@cocotb.test()
async def test_hold_drains(dut):
    """Under hold no new window traffic starts, what was decided drains, and busy falls."""
    bench = Bench(dut)
    bench.host_latency = 40
    await bench.start()
    bench.set_window(*window_range())
    lines = list({window_line(random.randrange(64), random.randrange(4)) for _ in range(30)})
    for laddr in lines:
        if random.random() < 0.5:
            bench.store(laddr, random.randrange(1, 16))
        else:
            bench.load(laddr, random.randrange(1, 16))
    await ClockCycles(dut.clk, 20)
    dut.win_hold.value = 1
    for _ in range(2000):
        await RisingEdge(dut.clk)
        if dut.bank0_window_busy.value == 0 and dut.bank1_window_busy.value == 0:
            break
    else:
        assert False, "window traffic never drained under hold"
    reads, writes = len(bench.host_reads), list(bench.host_b)
    await ClockCycles(dut.clk, 200)
    assert len(bench.host_reads) == reads and bench.host_b == writes, "window traffic started under hold"
    assert dut.bank0_window_busy.value == 0 and dut.bank1_window_busy.value == 0
    dut.win_hold.value = 0
    await bench.drain()


async def withhold_credits(bench, port, cu, count):
    """Answers `count` one-beat loads of tile `cu` whose credits stay with the tile.

    Credits return in order, so every later credit of the tile waits too, until
    release_credits.
    """
    delay = bench.credit_delay
    bench.credit_delay = (1 << 30, 1 << 30)
    reqs = []
    for index in range(count):
        bench.load(laddr_of(port.index, 50 + index, 7), 0x1, src=cu)
        reqs.append(port.queue[-1])
    assert await answered_within(bench, port, reqs, 2000) is not None, "withheld loads never answered"
    bench.credit_delay = delay


def release_credits(bench, port, cu):
    port.credit_due[cu] = [bench.cycle] * len(port.credit_due[cu])


async def answered_within(bench, port, reqs, cycles):
    """Cycles until every request has been accepted and answered, or None after `cycles`."""
    accepted = set()
    for cycle in range(cycles):
        await RisingEdge(bench.dut.clk)
        for index, req in enumerate(reqs):
            if "tag" in req and (req["warp"], req["tag"]) in port.outstanding:
                accepted.add(index)
        if len(accepted) == len(reqs) and all((req["warp"], req["tag"]) not in port.outstanding
                                              for req in reqs):
            return cycle
    return None


@cocotb.test()
async def test_hold_woken_two_beats(dut):
    """Under hold, a load woken by its fetch and needing two credits is answered while
    held-back loads of its tile wait, so window busy falls."""
    bench = Bench(dut)
    bench.host_latency = 150
    await bench.start()
    bench.set_window(*window_range())
    port = bench.ports[0]
    cu = 1
    # Two credits of the tile are left, as at the RL_FORMAL sizes
    await withhold_credits(bench, port, cu, XRSP_DEPTH - 2)
    bench.load(window_line(10, 0, bank=0), 0xF, src=cu)
    woken = port.queue[-1]
    await ClockCycles(dut.clk, 30)
    dut.win_hold.value = 1
    for set_idx in (20, 30):
        bench.load(window_line(set_idx, 1, bank=0), 0x1, src=cu)
    cycles = await answered_within(bench, port, [woken], 2000)
    assert cycles is not None, "woken load never answered under hold"
    for _ in range(100):
        await RisingEdge(dut.clk)
        if dut.bank0_window_busy.value == 0:
            break
    else:
        assert False, "window busy never fell under hold"
    dut._log.info("woken load answered %d cycles after the held loads were queued", cycles)
    dut.win_hold.value = 0
    release_credits(bench, port, cu)
    await bench.drain()


@cocotb.test()
async def test_turn_among_replays(dut):
    """A load woken by its fill and needing two credits is answered while one-credit loads of
    its tile replay at once behind slow write-throughs."""
    bench = Bench(dut, latency=60)
    bench.host_latency = 10
    bench.host_write_latency = 3000
    await bench.start()
    bench.set_window(*window_range())
    port = bench.ports[0]
    cu = 1
    # Write-throughs of two window lines that stay queued for thousands of cycles
    spin_lines = [window_line(set_idx, 2, bank=0) for set_idx in (21, 31)]
    for laddr in spin_lines:
        bench.store(laddr, 0x1, src=0)
    await ClockCycles(dut.clk, 40)
    await withhold_credits(bench, port, cu, XRSP_DEPTH - 2)
    bench.load(laddr_of(0, 11, 5), 0xF, src=cu)
    woken = port.queue[-1]
    # Sector 2 needs a fetch, which waits for the write-through of its line
    for laddr in spin_lines:
        bench.load(laddr, 0x4, src=cu)
    cycles = await answered_within(bench, port, [woken], 1500)
    assert cycles is not None and cycles <= 400, \
        f"woken load answered after {cycles} cycles, while the write-throughs were queued"
    dut._log.info("woken load answered after %d cycles", cycles)
    release_credits(bench, port, cu)
    bench.host_write_latency = 0
    await bench.drain(30000)
    await settle(bench)


@cocotb.test()
async def test_turn_stops_input(dut):
    """A turn that lacks its credits for long stops the bank input until it has gone."""
    bench = Bench(dut)
    bench.host_latency = 300
    await bench.start()
    bench.set_window(*window_range())
    port = bench.ports[0]
    cu = 1
    bench.load(window_line(12, 0, bank=0), 0xF, src=cu)
    woken = port.queue[-1]
    await ClockCycles(dut.clk, 20)
    # One credit of the tile left when the load wakes after its fetch
    await withhold_credits(bench, port, cu, XRSP_DEPTH - 1)
    await ClockCycles(dut.clk, 400)
    assert "tag" in woken and (woken["warp"], woken["tag"]) in port.outstanding, "load answered early"
    accepted = bench.accepted
    for index in range(8):
        bench.load(laddr_of(0, 20 + index, 8), 0x1, src=2)
    for _ in range(50):
        await RisingEdge(dut.clk)
        assert port.signal("req_ready").value == 0, "bank input open while a turn lacks its credits"
    assert bench.accepted == accepted, "request accepted while a turn lacks its credits"
    release_credits(bench, port, cu)
    cycles = await answered_within(bench, port, [woken], 200)
    assert cycles is not None, "load never answered after its credits returned"
    await bench.drain()


@cocotb.test()
async def test_window_random_mix(dut):
    """Mixed window and DRAM traffic in shared sets across advances, sweeps and holds."""
    bench = Bench(dut, latency=8)
    bench.host_latency = 15
    await bench.start()
    bench.set_window(*window_range())
    sets = [3, 30]
    lines = [window_line(set_idx, tag, bank=0) for set_idx in sets for tag in range(4)]
    lines += [laddr_of(0, set_idx, tag) for set_idx in sets for tag in range(14)]
    hot = random.sample(lines, 4)
    for _ in range(3000):
        laddr = random.choice(hot) if random.random() < 0.3 else random.choice(lines)
        choice = random.random()
        if choice < 0.4:
            bench.load(laddr, random.randrange(1, 16))
        elif choice < 0.75:
            bench.store(laddr, random.randrange(1, 16))
        else:
            bench.random_atomic(laddr)

    async def disturb():
        while not bench.idle():
            await ClockCycles(dut.clk, random.randrange(40, 160))
            await bench.advance()
            if random.random() < 0.4:
                await bench.sweep(urgent=random.random() < 0.5)
            if random.random() < 0.2:
                dut.win_hold.value = 1
                await ClockCycles(dut.clk, random.randrange(10, 60))
                dut.win_hold.value = 0

    await ClockCycles(dut.clk, 5)
    task = cocotb.start_soon(disturb())
    await bench.drain(200000)
    task.cancel()
    dut.win_hold.value = 0
    await settle(bench)
    for laddr in lines:
        if bench.is_window(laddr):
            base = laddr * LINE
            assert bench.host_line(laddr) == bytes(bench.mem[base:base + LINE]), \
                f"host copy of window line {laddr:#x} wrong"
