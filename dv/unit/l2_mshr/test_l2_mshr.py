"""Unit tests of the L2 MSHR file, its host read port and the DRAM port multiplexer."""

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

LADDR_W = 33
N_SECTOR = 4
N_MSHR = 32
N_WB = 4
N_BANK = 2
FIRST_BANK = 2
ALL_SECTORS = (1 << N_SECTOR) - 1

RES_NONE, RES_ALLOC, RES_MERGE, RES_RETRY = range(4)
RESP_OKAY = 0
RESP_SLVERR = 2
ERR_DRAM_READ = 2
ERR_DRAM_WB = 3
ERR_HOST_READ = 4
N_GEN = 16


def bank_of(laddr):
    fold = 0
    for pair in range(LADDR_W // 2):
        fold ^= (laddr >> (2 * pair)) & 3
    return fold ^ ((laddr >> (LADDR_W - 1)) & 1)


def laddr_of(bank, set_index, tag):
    laddr = (tag << 8) | (set_index << 2)
    return laddr | (bank ^ bank_of(laddr))


def set_of(laddr):
    return (laddr >> 2) & 63


def span_of(mask):
    if mask == 0:
        return 0
    low = (mask & -mask).bit_length() - 1
    high = mask.bit_length() - 1
    return ((1 << (high + 1)) - 1) & ~((1 << low) - 1)


def sectors_in(mask):
    return [sector for sector in range(N_SECTOR) if (mask >> sector) & 1]


def byte_mask(strb, n_bytes):
    mask = 0
    for byte in range(n_bytes):
        if (strb >> byte) & 1:
            mask |= 0xFF << (8 * byte)
    return mask


def field_of(value, bank, width):
    return (value >> (bank * width)) & ((1 << width) - 1)


def pack(values, width):
    word = 0
    for bank, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (bank * width)
    return word


@dataclass
class Config:
    latency: tuple = (20, 40)
    write_latency: tuple = (5, 20)
    interleave: bool = False
    ar_ready: float = 1.0
    aw_ready: float = 1.0
    w_ready: float = 1.0
    fill_ready: float = 1.0
    fill_done_delay: tuple = (1, 6)
    wb_data_delay: tuple = (1, 3)
    host_latency: tuple = (20, 40)
    host_ar_ready: float = 1.0
    host_r_gap: float = 0.0


@dataclass
class Cmd:
    laddr: int
    sectors: int
    way: int = 0
    window: int = 0
    gen: int = 0
    victim: tuple = None
    retries: int = 0


@dataclass
class Mshr:
    laddr: int
    way: int
    window: int
    gen: int
    required: int
    alloc_sectors: int
    merges: int = 0
    bursts: list = field(default_factory=list)
    open_bursts: int = 0
    filled: bool = False


@dataclass
class WbEntry:
    laddr: int
    strb: int
    data: int
    state: str = "reserved"
    resp: int = RESP_OKAY


class Memory:
    """Sparse DRAM image of 32 B sectors with a fixed pseudo-random background."""

    def __init__(self, seed):
        self.seed = seed
        self.sectors = {}

    def read(self, addr):
        if addr not in self.sectors:
            self.sectors[addr] = random.Random(self.seed * 7919 + addr).getrandbits(256)
        return self.sectors[addr]

    def write_line(self, laddr, strb, data):
        for sector in range(N_SECTOR):
            mask = byte_mask((strb >> (32 * sector)) & 0xFFFFFFFF, 32)
            chunk = (data >> (256 * sector)) & ((1 << 256) - 1)
            key = laddr * N_SECTOR + sector
            self.sectors[key] = (self.read(key) & ~mask) | (chunk & mask)

    def copy(self):
        other = Memory(self.seed)
        other.sectors = dict(self.sectors)
        return other


class Harness:
    """Pipeline stand-in driver, DRAM responder and scoreboard, one cycle at a time."""

    def __init__(self, dut, seed, cfg):
        self.dut = dut
        seed = seed * 1000003 + cocotb.RANDOM_SEED
        self.rng = random.Random(seed)
        self.cfg = cfg
        self.now = 0
        self.mem = Memory(seed)
        self.exp_mem = Memory(seed)
        self.host_mem = Memory(seed + 1)
        self.rd_err = set()
        self.wr_err = set()
        self.generators = [None] * N_BANK
        self.stats = {"alloc": 0, "merge": 0, "retry": 0, "covered": 0, "fill": 0, "wb": 0,
                      "wb_only": 0,
                      "r_beats": 0, "err_events": 0, "interleaved": 0, "full": 0, "wb_full": 0,
                      "host_alloc": 0, "host_fill": 0, "host_beats": 0, "host_interleaved": 0,
                      "both_r": 0, "host_r_held": 0, "gen_held": 0, "window_busy": 0}
        self.expected_errors = set()
        self.observed_errors = []
        self.finished = []
        self.used_lines = set()
        self.reset_model()

    # Model and responder state, dropped at reset
    def reset_model(self):
        self.mshr = [dict() for _ in range(N_BANK)]
        self.line_mshr = [dict() for _ in range(N_BANK)]
        self.wb = [dict() for _ in range(N_BANK)]
        self.cmd = [None] * N_BANK
        self.victim_lines = [set() for _ in range(N_BANK)]
        self.wb_data_due = [deque() for _ in range(N_BANK)]
        self.fill_done_due = [deque() for _ in range(N_BANK)]
        self.read_queues = {}
        self.r_current = None
        self.r_last_id = None
        self.aw_queue = deque()
        self.w_beats = deque()
        self.b_queue = []
        self.b_current = None
        self.drive_fill_ready = [1] * N_BANK
        self.block_ar = False
        self.block_host_ar = False
        self.r_beats_window = 0
        self.host_queues = [dict() for _ in range(N_BANK)]
        self.host_current = [None] * N_BANK
        self.host_last_id = [None] * N_BANK

    async def reset(self, cycles=5):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        self.clear_inputs()
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.reset_model()
        self.exp_mem = self.mem.copy()
        await RisingEdge(dut.clk)

    def clear_inputs(self):
        dut = self.dut
        for name in ("cmd_valid", "cmd_laddr", "cmd_sectors", "cmd_wb", "cmd_way",
                     "cmd_window", "cmd_gen", "wb_data_valid", "wb_data_idx",
                     "wb_data_laddr", "wb_data_strb", "wb_data_data", "fill_done_valid",
                     "fill_done_idx", "m_axi_rvalid", "m_axi_rid", "m_axi_rdata",
                     "m_axi_rresp", "m_axi_rlast", "m_axi_bvalid", "m_axi_bid",
                     "m_axi_bresp", "host_arready", "host_rvalid", "host_rid", "host_rdata",
                     "host_rresp", "host_rlast"):
            getattr(dut, name).value = 0
        dut.fill_ready.value = 0
        dut.m_axi_arready.value = 0
        dut.m_axi_awready.value = 0
        dut.m_axi_wready.value = 0

    # One clock: drive inputs after the edge, sample settled values
    async def cycle(self):
        await RisingEdge(self.dut.clk)
        self.now += 1
        self.drive()
        await ReadOnly()
        self.sample()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def drain(self, limit=20000):
        for _ in range(limit):
            if self.idle():
                return
            await self.cycle()
        raise AssertionError(f"not drained: {self.pending_summary()}")

    def idle(self):
        return (all(self.cmd[bank] is None and not self.mshr[bank] and not self.wb[bank]
                    for bank in range(N_BANK))
                and all(gen is None for gen in self.generators))

    def pending_summary(self):
        return {bank: (self.cmd[bank], sorted(self.mshr[bank]), sorted(self.wb[bank]))
                for bank in range(N_BANK)}

    # Lines and victims
    def random_line(self, bank, sets=64, tags=1 << 10):
        while True:
            laddr = laddr_of(bank, self.rng.randrange(sets), self.rng.randrange(tags))
            if laddr not in self.victim_lines[bank]:
                return laddr

    def fresh_line(self, bank):
        """A line no earlier command of this test has used."""
        while True:
            laddr = self.random_line(bank)
            if laddr not in self.used_lines:
                self.used_lines.add(laddr)
                return laddr

    def pick_victim(self, bank, avoid):
        while True:
            laddr = laddr_of(bank, self.rng.randrange(64), (1 << 24) | self.rng.randrange(1 << 10))
            if (laddr != avoid and laddr not in self.line_mshr[bank]
                    and laddr not in self.victim_lines[bank]):
                return laddr

    def make_victim(self, bank, avoid):
        laddr = self.pick_victim(bank, avoid)
        strb = self.rng.getrandbits(128) | 1
        data = self.rng.getrandbits(1024)
        return (laddr, strb, data)

    def error_trace(self, events):
        return [(bank, entry.laddr, entry.bursts) for bank in range(N_BANK)
                for entry in self.history(bank)
                if any(event[0] == bank and event[2] == entry.laddr << 7 for event in events)]

    def history(self, bank):
        return [entry for owner, entry in self.finished if owner == bank]

    def held_ways(self, bank, laddr):
        ways = 0
        for entry in self.mshr[bank].values():
            if set_of(entry.laddr) == set_of(laddr):
                ways |= 1 << entry.way
        return ways

    # Inputs for this cycle
    def drive(self):
        dut = self.dut
        cfg = self.cfg
        rng = self.rng
        cmd_fields = {name: [0] * N_BANK for name in
                      ("valid", "laddr", "sectors", "wb", "way", "window", "gen")}
        wb_fields = {name: [0] * N_BANK for name in ("valid", "idx", "laddr", "strb", "data")}
        done_valid = [0] * N_BANK
        done_idx = [0] * N_BANK
        fill_ready = [0] * N_BANK

        for bank in range(N_BANK):
            if self.cmd[bank] is None and self.generators[bank] is not None:
                try:
                    self.cmd[bank] = next(self.generators[bank])
                except StopIteration:
                    self.generators[bank] = None
            cmd = self.cmd[bank]
            if cmd is not None and cmd != "wait":
                cmd_fields["valid"][bank] = 1
                cmd_fields["laddr"][bank] = cmd.laddr
                cmd_fields["sectors"][bank] = cmd.sectors
                cmd_fields["wb"][bank] = int(cmd.victim is not None)
                cmd_fields["way"][bank] = cmd.way
                cmd_fields["window"][bank] = cmd.window
                cmd_fields["gen"][bank] = cmd.gen
            if cmd == "wait":
                self.cmd[bank] = None

            if self.wb_data_due[bank] and self.wb_data_due[bank][0][0] <= self.now:
                _, idx = self.wb_data_due[bank].popleft()
                entry = self.wb[bank][idx]
                wb_fields["valid"][bank] = 1
                wb_fields["idx"][bank] = idx
                wb_fields["laddr"][bank] = entry.laddr
                wb_fields["strb"][bank] = entry.strb
                wb_fields["data"][bank] = entry.data
                entry.state = "data"

            if self.fill_done_due[bank] and self.fill_done_due[bank][0][0] <= self.now:
                _, idx = self.fill_done_due[bank].popleft()
                done_valid[bank] = 1
                done_idx[bank] = idx
            fill_ready[bank] = int(rng.random() < cfg.fill_ready)

        self.drive_done = list(zip(done_valid, done_idx))
        self.drive_fill_ready = fill_ready
        dut.cmd_valid.value = pack(cmd_fields["valid"], 1)
        dut.cmd_laddr.value = pack(cmd_fields["laddr"], LADDR_W)
        dut.cmd_sectors.value = pack(cmd_fields["sectors"], N_SECTOR)
        dut.cmd_wb.value = pack(cmd_fields["wb"], 1)
        dut.cmd_way.value = pack(cmd_fields["way"], 4)
        dut.cmd_window.value = pack(cmd_fields["window"], 1)
        dut.cmd_gen.value = pack(cmd_fields["gen"], 4)
        dut.wb_data_valid.value = pack(wb_fields["valid"], 1)
        dut.wb_data_idx.value = pack(wb_fields["idx"], 2)
        dut.wb_data_laddr.value = pack(wb_fields["laddr"], LADDR_W)
        dut.wb_data_strb.value = pack(wb_fields["strb"], 128)
        dut.wb_data_data.value = pack(wb_fields["data"], 1024)
        dut.fill_done_valid.value = pack(done_valid, 1)
        dut.fill_done_idx.value = pack(done_idx, 5)
        dut.fill_ready.value = pack(fill_ready, 1)

        # DRAM port
        dut.m_axi_arready.value = int(not self.block_ar and rng.random() < cfg.ar_ready)
        dut.m_axi_awready.value = int(rng.random() < cfg.aw_ready)
        dut.m_axi_wready.value = int(rng.random() < cfg.w_ready)
        self.drive_r()
        self.drive_b()
        self.drive_host()

    def drive_r(self):
        dut = self.dut
        if self.r_current is None:
            due = [rid for rid, queue in self.read_queues.items()
                   if queue and queue[0]["due"] <= self.now]
            if due:
                if self.cfg.interleave:
                    rid = self.rng.choice(due)
                else:
                    started = [rid for rid in due if self.read_queues[rid][0]["beat"] > 0]
                    rid = started[0] if started else min(
                        due, key=lambda key: self.read_queues[key][0]["seq"])
                self.r_current = rid
        if self.r_current is None:
            dut.m_axi_rvalid.value = 0
            return
        burst = self.read_queues[self.r_current][0]
        sector = burst["first"] + burst["beat"]
        key = burst["laddr"] * N_SECTOR + sector
        dut.m_axi_rvalid.value = 1
        dut.m_axi_rid.value = self.r_current
        dut.m_axi_rdata.value = self.mem.read(key)
        dut.m_axi_rresp.value = RESP_SLVERR if key in self.rd_err else RESP_OKAY
        dut.m_axi_rlast.value = int(burst["beat"] == burst["len"])

    def drive_host(self):
        """Host port of each bank: AR ready, and R beats after a latency with random gaps."""
        dut = self.dut
        fields = {name: [0] * N_BANK for name in ("arready", "rvalid", "rid", "rdata", "rresp",
                                                   "rlast")}
        for bank in range(N_BANK):
            fields["arready"][bank] = int(not self.block_host_ar
                                          and self.rng.random() < self.cfg.host_ar_ready)
            queues = self.host_queues[bank]
            if self.host_current[bank] is None and self.rng.random() >= self.cfg.host_r_gap:
                due = [rid for rid, queue in queues.items()
                       if queue and queue[0]["due"] <= self.now]
                if due:
                    if self.cfg.interleave:
                        rid = self.rng.choice(due)
                    else:
                        started = [rid for rid in due if queues[rid][0]["beat"] > 0]
                        rid = started[0] if started else min(
                            due, key=lambda key: queues[key][0]["seq"])
                    self.host_current[bank] = rid
            rid = self.host_current[bank]
            if rid is None:
                continue
            burst = queues[rid][0]
            key = burst["laddr"] * N_SECTOR + burst["first"] + burst["beat"]
            fields["rvalid"][bank] = 1
            fields["rid"][bank] = rid
            fields["rdata"][bank] = self.host_mem.read(key)
            fields["rresp"][bank] = RESP_SLVERR if key in self.rd_err else RESP_OKAY
            fields["rlast"][bank] = int(burst["beat"] == burst["len"])
        dut.host_arready.value = pack(fields["arready"], 1)
        dut.host_rvalid.value = pack(fields["rvalid"], 1)
        dut.host_rid.value = pack(fields["rid"], 7)
        dut.host_rdata.value = pack(fields["rdata"], 256)
        dut.host_rresp.value = pack(fields["rresp"], 2)
        dut.host_rlast.value = pack(fields["rlast"], 1)

    def drive_b(self):
        dut = self.dut
        if self.b_current is None:
            due = [index for index, b in enumerate(self.b_queue) if b["due"] <= self.now]
            if due:
                self.b_current = self.b_queue.pop(self.rng.choice(due))
        if self.b_current is None:
            dut.m_axi_bvalid.value = 0
            return
        dut.m_axi_bvalid.value = 1
        dut.m_axi_bid.value = self.b_current["id"]
        dut.m_axi_bresp.value = self.b_current["resp"]

    # Settled values of this cycle
    def sample(self):
        dut = self.dut
        out = {name: int(getattr(dut, name).value) for name in (
            "res_kind", "res_idx", "res_wb_idx", "lk_mshr_hit", "lk_mshr_idx",
            "lk_mshr_sectors", "lk_merge_ok", "lk_wb_hit", "lk_wb_idx", "lk_held_ways",
            "mshr_free", "mshr_free_idx", "wb_free", "wb_free_idx", "fill_valid",
            "wb_release_valid", "wb_release_idx", "err_valid", "gen_held", "window_busy",
            "host_arvalid", "host_rready", "bank_r_fire")}
        for bank in range(N_BANK):
            self.sample_release(bank, out)
            self.check_free(bank, out)
            self.check_window(bank, out)
            self.sample_cmd(bank, out)
            self.sample_fill(bank, out)
            self.sample_error(bank, out)
            valid, idx = self.drive_done[bank]
            if valid:
                entry = self.mshr[bank].pop(idx)
                del self.line_mshr[bank][entry.laddr]
                self.finished.append((bank, entry))
        self.sample_port()
        self.sample_host(out)

    def sample_release(self, bank, out):
        if not field_of(out["wb_release_valid"], bank, 1):
            return
        idx = field_of(out["wb_release_idx"], bank, 2)
        entry = self.wb[bank].get(idx)
        assert entry is not None and entry.state == "b", f"bank {bank}: release of wb {idx}"
        if entry.resp == RESP_OKAY:
            self.exp_mem.write_line(entry.laddr, entry.strb, entry.data)
        del self.wb[bank][idx]
        self.victim_lines[bank].discard(entry.laddr)

    def check_free(self, bank, out):
        free = field_of(out["mshr_free"], bank, 1)
        assert free == int(len(self.mshr[bank]) < N_MSHR), f"bank {bank}: mshr_free {free}"
        self.stats["full"] += 1 - free
        if free:
            assert field_of(out["mshr_free_idx"], bank, 5) not in self.mshr[bank]
        wb_free = field_of(out["wb_free"], bank, 1)
        assert wb_free == int(len(self.wb[bank]) < N_WB), f"bank {bank}: wb_free {wb_free}"
        self.stats["wb_full"] += 1 - wb_free
        if wb_free:
            assert field_of(out["wb_free_idx"], bank, 2) not in self.wb[bank]

    def check_window(self, bank, out):
        held = 0
        for entry in self.mshr[bank].values():
            if entry.window:
                held |= 1 << entry.gen
        got = field_of(out["gen_held"], bank, N_GEN)
        assert got == held, f"bank {bank}: gen_held {got:#06x} != {held:#06x}"
        busy = field_of(out["window_busy"], bank, 1)
        assert busy == int(held != 0), f"bank {bank}: window_busy {busy}"
        self.stats["gen_held"] += bin(held).count("1")
        self.stats["window_busy"] += busy

    def sample_cmd(self, bank, out):
        cmd = self.cmd[bank]
        if cmd is None or cmd == "wait":
            return
        hit = field_of(out["lk_mshr_hit"], bank, 1)
        entry_idx = self.line_mshr[bank].get(cmd.laddr)
        assert hit == int(entry_idx is not None), f"bank {bank}: lookup hit {hit} for {cmd.laddr:#x}"
        if hit:
            idx = field_of(out["lk_mshr_idx"], bank, 5)
            assert idx == entry_idx, f"bank {bank}: lookup idx {idx} != {entry_idx}"
            entry = self.mshr[bank][idx]
            sectors = field_of(out["lk_mshr_sectors"], bank, 4)
            assert sectors & entry.required == entry.required, "lookup sectors miss a request"
            assert sectors & ~span_of(entry.required) == 0, "lookup sectors beyond the span"
            if entry.filled:
                assert not field_of(out["lk_merge_ok"], bank, 1), "merge_ok after hand-over"
        wb_lines = {entry.laddr: idx for idx, entry in self.wb[bank].items()
                    if entry.state != "reserved"}
        wb_hit = field_of(out["lk_wb_hit"], bank, 1)
        assert wb_hit == int(cmd.laddr in wb_lines), f"bank {bank}: wb hit {wb_hit}"
        if wb_hit:
            assert field_of(out["lk_wb_idx"], bank, 2) == wb_lines[cmd.laddr]
        held = field_of(out["lk_held_ways"], bank, 16)
        assert held == self.held_ways(bank, cmd.laddr), f"bank {bank}: held ways {held:#x}"

        kind = field_of(out["res_kind"], bank, 2)
        if kind == RES_ALLOC:
            if cmd.sectors == 0:
                # Only a write-back entry, for a store over a dirty victim
                self.stats["wb_only"] += 1
            else:
                idx = field_of(out["res_idx"], bank, 5)
                assert idx not in self.mshr[bank]
                self.mshr[bank][idx] = Mshr(cmd.laddr, cmd.way, cmd.window, cmd.gen,
                                            cmd.sectors, cmd.sectors)
                self.line_mshr[bank][cmd.laddr] = idx
                self.stats["alloc"] += 1
                self.stats["host_alloc"] += cmd.window
            if cmd.victim is not None:
                wb_idx = field_of(out["res_wb_idx"], bank, 2)
                assert wb_idx not in self.wb[bank]
                laddr, strb, data = cmd.victim
                self.wb[bank][wb_idx] = WbEntry(laddr, strb, data)
                self.victim_lines[bank].add(laddr)
                delay = self.rng.randint(*self.cfg.wb_data_delay)
                self.wb_data_due[bank].append((self.now + delay, wb_idx))
                self.stats["wb"] += 1
            self.cmd[bank] = None
        elif kind == RES_MERGE:
            idx = field_of(out["res_idx"], bank, 5)
            entry = self.mshr[bank][idx]
            assert not entry.filled, "merge into a handed-over MSHR"
            entry.required |= cmd.sectors
            entry.merges += 1
            self.stats["merge"] += 1
            self.cmd[bank] = None
        elif kind == RES_NONE:
            self.stats["covered"] += 1
            self.cmd[bank] = None
        else:
            cmd.retries += 1
            self.stats["retry"] += 1
            assert cmd.retries < 5000, f"bank {bank}: command stuck {cmd}"

    def sample_fill(self, bank, out):
        if not (field_of(out["fill_valid"], bank, 1) and self.drive_fill_ready[bank]):
            return
        dut = self.dut
        idx = field_of(int(dut.fill_mshr.value), bank, 5)
        laddr = field_of(int(dut.fill_laddr.value), bank, LADDR_W)
        sectors = field_of(int(dut.fill_sectors.value), bank, 4)
        err = field_of(int(dut.fill_err.value), bank, 4)
        data = field_of(int(dut.fill_data.value), bank, 1024)
        entry = self.mshr[bank].get(idx)
        assert entry is not None and not entry.filled, f"bank {bank}: fill of MSHR {idx}"
        assert laddr == entry.laddr, f"bank {bank}: fill line {laddr:#x} != {entry.laddr:#x}"
        assert field_of(int(dut.fill_way.value), bank, 4) == entry.way
        assert field_of(int(dut.fill_window.value), bank, 1) == entry.window
        assert field_of(int(dut.fill_gen.value), bank, 4) == entry.gen
        assert entry.open_bursts == 0, f"bank {bank}: fill with {entry.open_bursts} bursts open"
        fetched = 0
        for burst in entry.bursts:
            fetched |= burst
        assert sectors == fetched, f"bank {bank}: fill sectors {sectors:#x} != fetched {fetched:#x}"
        assert sectors & entry.required == entry.required, "fill misses a requested sector"
        exp_err = 0
        for sector in sectors_in(sectors):
            key = laddr * N_SECTOR + sector
            if key in self.rd_err:
                exp_err |= 1 << sector
                continue
            got = (data >> (256 * sector)) & ((1 << 256) - 1)
            source = self.host_mem if entry.window else self.exp_mem
            assert got == source.read(key), f"bank {bank}: line {laddr:#x} sector {sector} data"
        assert err == exp_err, f"bank {bank}: fill err {err:#x} != {exp_err:#x}"
        entry.filled = True
        self.stats["fill"] += 1
        self.stats["host_fill"] += entry.window
        delay = self.rng.randint(*self.cfg.fill_done_delay)
        self.fill_done_due[bank].append((self.now + delay, idx))

    def sample_error(self, bank, out):
        if not field_of(out["err_valid"], bank, 1):
            return
        cause = field_of(int(self.dut.err_cause.value), bank, 3)
        addr = field_of(int(self.dut.err_addr.value), bank, 40)
        event = (bank, cause, addr)
        assert event in self.expected_errors, f"unexpected error event {event}"
        self.observed_errors.append(event)
        self.stats["err_events"] += 1

    def sample_port(self):
        dut = self.dut
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
            self.port_ar(int(dut.m_axi_arid.value), int(dut.m_axi_araddr.value),
                         int(dut.m_axi_arlen.value), int(dut.m_axi_arsize.value),
                         int(dut.m_axi_arburst.value))
        if self.r_current is not None and int(dut.m_axi_rready.value):
            self.port_r()
        if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
            self.port_aw(int(dut.m_axi_awid.value), int(dut.m_axi_awaddr.value),
                         int(dut.m_axi_awlen.value), int(dut.m_axi_awsize.value),
                         int(dut.m_axi_awburst.value))
        if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
            last = int(dut.m_axi_wlast.value)
            self.w_beats.append((int(dut.m_axi_wdata.value), int(dut.m_axi_wstrb.value), last))
            assert last == int(len(self.w_beats) % 4 == 0), "WLAST not on the fourth beat"
        self.match_writes()
        if self.b_current is not None and int(dut.m_axi_bready.value):
            self.port_b()

    def sample_host(self, out):
        dut = self.dut
        for bank in range(N_BANK):
            if field_of(out["host_arvalid"], bank, 1) and self.drive_host_arready(bank):
                self.port_ar(field_of(int(dut.host_arid.value), bank, 7),
                             field_of(int(dut.host_araddr.value), bank, 40),
                             field_of(int(dut.host_arlen.value), bank, 8),
                             field_of(int(dut.host_arsize.value), bank, 3),
                             field_of(int(dut.host_arburst.value), bank, 2), host_bank=bank)
            if self.host_current[bank] is None:
                continue
            if field_of(out["host_rready"], bank, 1):
                if field_of(out["bank_r_fire"], bank, 1):
                    self.stats["both_r"] += 1
                self.host_r(bank)
            else:
                self.stats["host_r_held"] += 1

    def drive_host_arready(self, bank):
        return field_of(int(self.dut.host_arready.value), bank, 1)

    def host_r(self, bank):
        rid = self.host_current[bank]
        queue = self.host_queues[bank][rid]
        burst = queue[0]
        key = burst["laddr"] * N_SECTOR + burst["first"] + burst["beat"]
        if key in self.rd_err:
            self.expected_errors.add((bank, ERR_HOST_READ, burst["laddr"] << 7))
        if (self.host_last_id[bank] is not None and self.host_last_id[bank] != rid
                and burst["beat"] > 0):
            self.stats["host_interleaved"] += 1
        self.host_last_id[bank] = rid
        self.stats["host_beats"] += 1
        if burst["beat"] == burst["len"]:
            queue.popleft()
            self.mshr[bank][burst["idx"]].open_bursts -= 1
        else:
            burst["beat"] += 1
        self.host_current[bank] = None

    def port_ar(self, rid, addr, length, size, burst, host_bank=None):
        if host_bank is None:
            bank, idx = rid >> 5, rid & 31
        else:
            bank, idx = host_bank, rid & 31
            assert rid >> 5 == FIRST_BANK + bank, f"host ARID {rid:#x} for bank {bank}"
        entry = self.mshr[bank].get(idx)
        assert entry is not None and not entry.filled, f"AR for idle MSHR {bank}/{idx}"
        assert entry.window == int(host_bank is not None), (
            f"MSHR {bank}/{idx} with window {entry.window} fetched on the wrong port")
        assert addr >> 7 == entry.laddr, f"AR address {addr:#x} for line {entry.laddr:#x}"
        assert addr & 31 == 0 and size == 5 and burst == 1, "AR size or burst"
        first = (addr >> 5) & 3
        assert first + length < N_SECTOR, "AR crosses the line"
        mask = span_of((1 << first) | (1 << (first + length)))
        earlier = 0
        for prior in entry.bursts:
            earlier |= prior
        ends = (1 << first) | (1 << (first + length))
        assert ends & entry.required & ~earlier == ends, (
            f"burst {mask:#x} ends on a sector not newly requested (required "
            f"{entry.required:#x}, fetched {earlier:#x})")
        assert len(entry.bursts) <= entry.merges, "more bursts than allocation and merges"
        assert entry.open_bursts < 2, "third open burst on one ID"
        entry.bursts.append(mask)
        entry.open_bursts += 1
        if host_bank is not None:
            latency = self.rng.randint(*self.cfg.host_latency)
            queue = self.host_queues[bank].setdefault(rid, deque())
        else:
            latency = self.rng.randint(*self.cfg.latency)
            queue = self.read_queues.setdefault(rid, deque())
        queue.append({"laddr": entry.laddr, "first": first, "len": length, "beat": 0,
                      "due": self.now + latency, "seq": self.now, "bank": bank, "idx": idx})

    def port_r(self):
        rid = self.r_current
        queue = self.read_queues[rid]
        burst = queue[0]
        key = burst["laddr"] * N_SECTOR + burst["first"] + burst["beat"]
        if key in self.rd_err:
            self.expected_errors.add((burst["bank"], ERR_DRAM_READ, burst["laddr"] << 7))
        if self.r_last_id is not None and self.r_last_id != rid and burst["beat"] > 0:
            self.stats["interleaved"] += 1
        self.r_last_id = rid
        self.stats["r_beats"] += 1
        self.r_beats_window += 1
        if burst["beat"] == burst["len"]:
            queue.popleft()
            entry = self.mshr[burst["bank"]][burst["idx"]]
            entry.open_bursts -= 1
        else:
            burst["beat"] += 1
        self.r_current = None

    def port_aw(self, wid, addr, length, size, burst):
        bank, idx = (wid >> 5) & 1, wid & 3
        assert wid & 0x1C == 0, f"AW id {wid:#x}"
        entry = self.wb[bank].get(idx)
        assert entry is not None and entry.state == "data", f"AW for wb {bank}/{idx}"
        assert addr == entry.laddr << 7 and length == 3 and size == 5 and burst == 1, "AW fields"
        entry.state = "aw"
        self.aw_queue.append((bank, idx))

    def match_writes(self):
        while self.aw_queue and len(self.w_beats) >= 4:
            self.port_write()

    def port_write(self):
        bank, idx = self.aw_queue.popleft()
        entry = self.wb[bank][idx]
        strb = 0
        data = 0
        for beat in range(4):
            beat_data, beat_strb, last = self.w_beats.popleft()
            assert last == int(beat == 3), f"WLAST on beat {beat}"
            strb |= beat_strb << (32 * beat)
            data |= beat_data << (256 * beat)
        assert strb == entry.strb, f"wb {bank}/{idx}: strobes differ"
        assert data == entry.data, f"wb {bank}/{idx}: data differs"
        resp = RESP_OKAY
        if entry.laddr in self.wr_err:
            resp = RESP_SLVERR
            self.expected_errors.add((bank, ERR_DRAM_WB, entry.laddr << 7))
        else:
            self.mem.write_line(entry.laddr, strb, data)
        entry.resp = resp
        latency = self.rng.randint(*self.cfg.write_latency)
        self.b_queue.append({"id": (bank << 5) | idx, "resp": resp, "due": self.now + latency,
                             "bank": bank, "idx": idx})

    def port_b(self):
        b = self.b_current
        entry = self.wb[b["bank"]][b["idx"]]
        assert entry.state == "aw"
        entry.state = "b"
        self.b_current = None


async def start(dut, seed, cfg):
    dut.rst_n.value = 0
    dut.started.value = 1
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    harness = Harness(dut, seed, cfg)
    await harness.reset()
    return harness


def random_traffic(harness, bank, count, wb_rate=0.3, merge_rate=0.3, sets=64, tags=1 << 10):
    """Misses with random sectors, repeats of recent lines to merge, dirty victims."""
    rng = harness.rng
    recent = deque(maxlen=8)
    for _ in range(count):
        if recent and rng.random() < merge_rate:
            laddr = rng.choice(recent)
            if laddr in harness.victim_lines[bank]:
                laddr = harness.random_line(bank, sets, tags)
        else:
            laddr = harness.random_line(bank, sets, tags)
        recent.append(laddr)
        sectors = rng.randrange(1, ALL_SECTORS + 1)
        victim = harness.make_victim(bank, laddr) if rng.random() < wb_rate else None
        yield Cmd(laddr, sectors, way=rng.randrange(16), window=rng.randrange(2),
                  gen=rng.randrange(16), victim=victim)
        for _ in range(rng.randrange(3)):
            yield "wait"


@cocotb.test()
async def test_alloc_basic(dut):
    """Allocations with and without write-back, one burst each, in-order R."""
    harness = await start(dut, 1, Config())
    for bank in range(N_BANK):
        harness.generators[bank] = random_traffic(harness, bank, 300, merge_rate=0.0)
    await harness.drain()
    stats = harness.stats
    assert stats["alloc"] + stats["merge"] + stats["covered"] == 600, stats
    assert stats["fill"] == stats["alloc"] and stats["alloc"] > 580, stats
    assert harness.stats["wb"] > 100, harness.stats
    dut._log.info("stats %s", harness.stats)


@cocotb.test()
async def test_merge(dut):
    """Merges that widen a waiting burst and merges that open a second burst."""
    harness = await start(dut, 2, Config(latency=(60, 60)))

    # AR held off: the later allocations are still waiting when their merges land
    harness.block_ar = True
    lines = [[harness.fresh_line(bank) for _ in range(8)] for bank in range(N_BANK)]

    def widen(bank):
        for laddr in lines[bank]:
            yield Cmd(laddr, 0b0010)
        for laddr in lines[bank]:
            yield Cmd(laddr, 0b1000)
        for laddr in lines[bank]:
            yield Cmd(laddr, 0b0001)

    for bank in range(N_BANK):
        harness.generators[bank] = widen(bank)
    await harness.run(60)
    harness.block_ar = False
    await harness.drain()
    single = sum(1 for bank in range(N_BANK) for entry in harness.history(bank)
                 if len(entry.bursts) == 1 and entry.bursts[0] == 0b1111)
    several = sum(1 for bank in range(N_BANK) for entry in harness.history(bank)
                  if len(entry.bursts) > 1)
    assert single >= 10 and several >= 2, (single, several)

    # Merges after the first burst left: one more burst each, same ID
    harness.finished.clear()

    def second(bank):
        for laddr in [harness.fresh_line(bank) for _ in range(6)]:
            yield Cmd(laddr, 0b0001)
            for _ in range(10):
                yield "wait"
            yield Cmd(laddr, 0b1100)
            for _ in range(10):
                yield "wait"
            yield Cmd(laddr, 0b0010)
            yield Cmd(laddr, 0b0011)

    for bank in range(N_BANK):
        harness.generators[bank] = second(bank)
    await harness.drain()
    bursts = [entry.bursts for bank in range(N_BANK) for entry in harness.history(bank)]
    assert all(b == [0b0001, 0b1100, 0b0010] for b in bursts), bursts
    assert harness.stats["merge"] >= 2 * 8 * 2 + 2 * 6 * 2, harness.stats
    dut._log.info("stats %s", harness.stats)


@cocotb.test()
async def test_interleave(dut):
    """R beats of different IDs interleaved, random latency, merges and victims."""
    cfg = Config(latency=(10, 80), interleave=True, fill_done_delay=(1, 12))
    harness = await start(dut, 3, cfg)
    for bank in range(N_BANK):
        harness.generators[bank] = random_traffic(harness, bank, 500, sets=8, tags=16)
    await harness.drain()
    assert harness.stats["interleaved"] > 100, harness.stats
    assert harness.stats["merge"] > 50, harness.stats
    dut._log.info("stats %s", harness.stats)


@cocotb.test()
async def test_errors(dut):
    """SLVERR on read sectors and on write-backs: err bits, error events, data lost."""
    harness = await start(dut, 4, Config(latency=(20, 30)))
    bad_reads = []
    bad_writes = []

    def traffic(bank):
        for step in range(40):
            laddr = harness.fresh_line(bank)
            sectors = harness.rng.randrange(1, ALL_SECTORS + 1)
            victim = harness.make_victim(bank, laddr)
            if step % 4 == 0:
                sector = harness.rng.choice(sectors_in(span_of(sectors)))
                harness.rd_err.add(laddr * N_SECTOR + sector)
                bad_reads.append((bank, ERR_DRAM_READ, laddr << 7))
            if step % 5 == 0:
                harness.wr_err.add(victim[0])
                bad_writes.append((bank, ERR_DRAM_WB, victim[0] << 7))
            yield Cmd(laddr, sectors, victim=victim)
            for _ in range(60):
                yield "wait"

    for bank in range(N_BANK):
        harness.generators[bank] = traffic(bank)
    await harness.drain()
    await harness.run(10)
    assert set(harness.observed_errors) == set(bad_reads) | set(bad_writes), (
        set(bad_reads) | set(bad_writes)) ^ set(harness.observed_errors)
    dupes = [event for event in set(harness.observed_errors)
             if harness.observed_errors.count(event) > 1]
    assert len(harness.observed_errors) == len(bad_reads) + len(bad_writes), (
        dupes, harness.error_trace(dupes))

    # Lost write-backs leave DRAM as it was: refetch the victims and compare
    def refetch(bank):
        for _, _, addr in [event for event in bad_writes if event[0] == bank]:
            yield Cmd(addr >> 7, ALL_SECTORS)

    for bank in range(N_BANK):
        harness.generators[bank] = refetch(bank)
    await harness.drain()
    dut._log.info("stats %s", harness.stats)


@cocotb.test()
async def test_wb_hazard(dut):
    """A miss to a line still in the write-back buffer waits for its write response."""
    harness = await start(dut, 5, Config(write_latency=(80, 120)))

    def traffic(bank):
        for _ in range(20):
            laddr = harness.fresh_line(bank)
            victim = harness.make_victim(bank, laddr)
            yield Cmd(laddr, 0b0001, victim=victim)
            for _ in range(20):
                yield "wait"
            yield Cmd(victim[0], ALL_SECTORS)

    for bank in range(N_BANK):
        harness.generators[bank] = traffic(bank)
    await harness.drain()
    assert harness.stats["retry"] > 20 * 2 * 30, harness.stats
    dut._log.info("stats %s", harness.stats)


@cocotb.test()
async def test_wb_only(dut):
    """Allocations with no sectors reserve only a write-back entry, even with every MSHR busy."""
    harness = await start(dut, 8, Config(latency=(30, 60), write_latency=(10, 40)))

    # Every MSHR waits on a held AR channel while eight victims pass through
    harness.block_ar = True

    def full_then_victims(bank):
        for _ in range(N_MSHR):
            yield Cmd(harness.fresh_line(bank), ALL_SECTORS)
        for _ in range(8):
            laddr = harness.fresh_line(bank)
            yield Cmd(laddr, 0, victim=harness.make_victim(bank, laddr))

    for bank in range(N_BANK):
        harness.generators[bank] = full_then_victims(bank)
    for _ in range(3000):
        await harness.cycle()
        if all(gen is None and harness.cmd[bank] is None and not harness.wb[bank]
               for bank, gen in enumerate(harness.generators)):
            break
    assert harness.stats["wb_only"] == 2 * 8, harness.stats
    assert harness.stats["full"] > 100, harness.stats
    assert all(len(harness.mshr[bank]) == N_MSHR for bank in range(N_BANK))
    harness.block_ar = False
    await harness.drain()

    # Mixed with misses, merges and ordinary victims
    def mixed(bank):
        for cmd in random_traffic(harness, bank, 400, sets=16, tags=64):
            if cmd != "wait" and harness.rng.random() < 0.25:
                laddr = harness.fresh_line(bank)
                yield Cmd(laddr, 0, victim=harness.make_victim(bank, laddr))
            yield cmd

    for bank in range(N_BANK):
        harness.generators[bank] = mixed(bank)
    await harness.drain()
    assert harness.stats["wb_only"] > 2 * 8 + 100, harness.stats
    dut._log.info("stats %s", harness.stats)


async def stream(harness, cap, cycles, warmup=600):
    def traffic(bank):
        tag = 0
        while True:
            if len(harness.mshr[bank]) >= cap:
                yield "wait"
                continue
            tag += 1
            yield Cmd(laddr_of(bank, tag % 64, 0x1000 + tag // 64), ALL_SECTORS)

    for bank in range(N_BANK):
        harness.generators[bank] = traffic(bank)
    await harness.run(warmup)
    harness.r_beats_window = 0
    await harness.run(cycles)
    busy = harness.r_beats_window / cycles
    for bank in range(N_BANK):
        harness.generators[bank] = None
    await harness.drain()
    return busy


@cocotb.test()
async def test_stream(dut):
    """Full-line misses at 200-cycle latency keep the DRAM port at least 85% busy."""
    cfg = Config(latency=(200, 200), fill_done_delay=(4, 4))
    harness = await start(dut, 6, cfg)
    busy_full = await stream(harness, N_MSHR, 3000)
    busy_budget = await stream(harness, 23, 3000)
    dut._log.info("port data busy: %.3f with 32 MSHRs a bank, %.3f with 23 lines a bank",
                  busy_full, busy_budget)
    assert harness.stats["full"] > 1000, harness.stats
    assert busy_full >= 0.85, busy_full
    assert busy_budget >= 0.85, busy_budget


@cocotb.test()
async def test_random_reset(dut):
    """Backpressure everywhere, then reset under traffic, then clean traffic again."""
    cfg = Config(latency=(5, 120), write_latency=(2, 40), interleave=True, ar_ready=0.6,
                 aw_ready=0.5, w_ready=0.6, fill_ready=0.5, fill_done_delay=(1, 20),
                 wb_data_delay=(1, 6), host_latency=(5, 120), host_ar_ready=0.6,
                 host_r_gap=0.3)
    harness = await start(dut, 7, cfg)
    for bank in range(N_BANK):
        harness.generators[bank] = random_traffic(harness, bank, 100000, sets=16, tags=32)
    await harness.run(3000)
    assert any(harness.mshr[bank] for bank in range(N_BANK))
    await harness.reset(3)
    for bank in range(N_BANK):
        harness.generators[bank] = random_traffic(harness, bank, 400, sets=16, tags=32)
    await harness.drain()
    assert harness.stats["fill"] > 400 and harness.stats["wb_full"] > 100, harness.stats
    assert harness.stats["host_fill"] > 150, harness.stats
    dut._log.info("stats %s", harness.stats)


def window_traffic(harness, bank, count, window_rate, merge_rate=0.3, sets=16, tags=64):
    """Random misses and merges where a share of the allocations are window lines."""
    for cmd in random_traffic(harness, bank, count, merge_rate=merge_rate, sets=sets, tags=tags):
        if cmd != "wait":
            cmd.window = int(harness.rng.random() < window_rate)
        yield cmd


@cocotb.test()
async def test_host_fetch(dut):
    """Window allocations fetch on the host port with bank IDs, merges add host bursts."""
    cfg = Config(host_latency=(10, 80), interleave=True, host_ar_ready=0.7, host_r_gap=0.3,
                 fill_done_delay=(1, 12))
    harness = await start(dut, 11, cfg)
    for bank in range(N_BANK):
        harness.generators[bank] = window_traffic(harness, bank, 400, 1.0)
    await harness.drain()
    stats = harness.stats
    assert stats["host_alloc"] == stats["alloc"] and stats["host_fill"] == stats["fill"], stats
    assert stats["r_beats"] == 0 and stats["host_fill"] > 500, stats
    assert stats["host_interleaved"] > 50 and stats["merge"] > 50, stats
    several = sum(1 for bank in range(N_BANK) for entry in harness.history(bank)
                  if len(entry.bursts) > 1)
    assert several > 10, several
    dut._log.info("stats %s", stats)


@cocotb.test()
async def test_host_and_dram(dut):
    """Host and DRAM R beats in one cycle: both kept, host RREADY held only when needed."""
    cfg = Config(latency=(20, 40), host_latency=(20, 40), interleave=True,
                 fill_done_delay=(1, 4))
    harness = await start(dut, 12, cfg)
    for bank in range(N_BANK):
        harness.generators[bank] = window_traffic(harness, bank, 600, 0.5, merge_rate=0.1,
                                                  sets=64, tags=1 << 10)
    await harness.drain()
    stats = harness.stats
    assert stats["both_r"] > 200, stats
    assert stats["host_r_held"] > 0, stats
    assert 0.3 * stats["fill"] < stats["host_fill"] < 0.7 * stats["fill"], stats
    assert stats["fill"] == stats["alloc"], stats

    # The DRAM port never sees backpressure from the host queue
    assert int(dut.m_axi_rready.value) == 1
    dut._log.info("stats %s", stats)


@cocotb.test()
async def test_host_errors(dut):
    """Read errors on host fetches give error bits and HOST_READ, DRAM ones DRAM_READ."""
    harness = await start(dut, 13, Config(latency=(20, 30), host_latency=(20, 30)))
    expected = []

    def traffic(bank):
        for step in range(60):
            laddr = harness.fresh_line(bank)
            sectors = harness.rng.randrange(1, ALL_SECTORS + 1)
            window = step % 2
            if step % 3 == 0:
                sector = harness.rng.choice(sectors_in(span_of(sectors)))
                harness.rd_err.add(laddr * N_SECTOR + sector)
                cause = ERR_HOST_READ if window else ERR_DRAM_READ
                expected.append((bank, cause, laddr << 7))
            yield Cmd(laddr, sectors, window=window, gen=step % N_GEN)
            for _ in range(40):
                yield "wait"

    for bank in range(N_BANK):
        harness.generators[bank] = traffic(bank)
    await harness.drain()
    await harness.run(10)
    assert sorted(harness.observed_errors) == sorted(expected), (
        set(expected) ^ set(harness.observed_errors))
    assert any(event[1] == ERR_HOST_READ for event in expected), expected

    # Both causes at once: host and DRAM errors land together and neither is lost
    harness.observed_errors.clear()
    harness.expected_errors.clear()
    expected.clear()

    def burst(bank):
        for _ in range(8):
            for window in (0, 1):
                laddr = harness.fresh_line(bank)
                harness.rd_err.add(laddr * N_SECTOR)
                expected.append((bank, ERR_HOST_READ if window else ERR_DRAM_READ, laddr << 7))
                yield Cmd(laddr, 0b0001, window=window)
            for _ in range(80):
                yield "wait"

    harness.cfg.latency = (30, 30)
    harness.cfg.host_latency = (30, 30)
    for bank in range(N_BANK):
        harness.generators[bank] = burst(bank)
    await harness.drain()
    await harness.run(10)
    assert sorted(harness.observed_errors) == sorted(expected), (
        set(expected) ^ set(harness.observed_errors))
    dut._log.info("stats %s", harness.stats)


@cocotb.test()
async def test_gen_held(dut):
    """Held generations rise with window allocations and fall at fill done, window_busy too."""
    harness = await start(dut, 14, Config(host_latency=(10, 20), fill_done_delay=(30, 60)))
    harness.block_host_ar = True
    gens = [[3, 3, 7, 15, 0], [1, 9, 9, 14, 2]]

    def allocate(bank):
        for gen in gens[bank]:
            yield Cmd(harness.fresh_line(bank), ALL_SECTORS, window=1, gen=gen)
        for _ in range(3):
            yield Cmd(harness.fresh_line(bank), ALL_SECTORS, window=0, gen=11)

    for bank in range(N_BANK):
        harness.generators[bank] = allocate(bank)
    await harness.run(100)
    for bank in range(N_BANK):
        want = sum(1 << gen for gen in set(gens[bank]))
        assert field_of(int(dut.gen_held.value), bank, N_GEN) == want
        assert field_of(int(dut.window_busy.value), bank, 1) == 1

    # Release one generation at a time: the bit stays while any MSHR of it waits
    harness.block_host_ar = False
    falls = 0
    last = int(dut.gen_held.value)
    settle = 2
    for _ in range(2000):
        await harness.cycle()
        now = int(dut.gen_held.value)
        falls += bin(last & ~now).count("1")
        last = now
        if harness.idle():
            settle -= 1
            if settle == 0:
                break
    assert harness.idle(), harness.pending_summary()
    assert int(dut.gen_held.value) == 0 and int(dut.window_busy.value) == 0
    assert falls == sum(len(set(gen_list)) for gen_list in gens), falls

    # Random window traffic keeps the per-cycle comparison busy
    for bank in range(N_BANK):
        harness.generators[bank] = window_traffic(harness, bank, 300, 0.6)
    harness.cfg.fill_done_delay = (1, 30)
    await harness.drain()
    assert harness.stats["gen_held"] > 1000 and harness.stats["window_busy"] > 500, harness.stats
    dut._log.info("stats %s", harness.stats)
