"""Unit tests of the L2 write-through unit against a host write model."""

import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

BANK = 2
N_ENTRY = 8
N_LINE = 2
LADDR_W = 33
RSP_W = 95
BEATS = 4
RESP_OKAY = 0
RESP_SLVERR = 2
ERR_HOST_WR = 5
WRITE_ID = BANK << 5

# Cycles from the reservation against o_free to the push, as for P2 to P5
PUSH_DELAY = 3


@dataclass
class Config:
    push_rate: float = 0.5
    aw_ready: float = 1.0
    w_ready: float = 1.0
    b_latency: tuple = (5, 20)
    b_gap: float = 0.0
    ack_take: float = 1.0
    err_rate: float = 0.0
    lines: int = 0
    word_rate: float = 0.3


@dataclass
class Entry:
    laddr: int
    strb: int
    data: int
    rsp: int
    seq: int
    err: bool = False
    aw: bool = False
    w_beats: int = 0
    b: bool = False


class Harness:
    """Pipeline stand-in, host write model and scoreboard, one cycle at a time."""

    def __init__(self, dut, seed, cfg):
        self.dut = dut
        self.rng = random.Random(seed * 1000003 + cocotb.RANDOM_SEED)
        self.cfg = cfg
        self.now = 0
        self.seq = 0
        self.stats = {"push": 0, "ack": 0, "err": 0, "b": 0, "hit_queued": 0,
                      "hit_waiting": 0, "miss_after_b": 0, "max_used": 0,
                      "max_waiting_b": 0, "aw_stall": 0, "w_stall": 0, "full_push": 0,
                      "ack_held": 0}
        self.line_pool = [self.rng.getrandbits(LADDR_W) for _ in range(max(cfg.lines, 1))]
        self.generating = True
        self.reset_model()

    def reset_model(self):
        self.entries = deque()
        self.reserved = deque()
        self.aw_next = 0
        self.w_entry = 0
        self.b_queue = deque()
        self.b_current = None
        self.err_due = None
        self.retired = set()
        self.drive_push = None
        self.drive_take = False
        self.lookup = 0

    async def reset(self, cycles=4):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        self.clear_inputs()
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.reset_model()
        await RisingEdge(dut.clk)

    def clear_inputs(self):
        dut = self.dut
        for name in ("push_valid", "push_laddr", "push_strb", "push_data", "push_rsp",
                     "lookup_laddr", "ack_take", "awready", "wready", "bvalid", "bid", "bresp"):
            getattr(dut, name).value = 0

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
        self.generating = False
        for _ in range(limit):
            if not self.entries and not self.reserved:
                await self.run(3)
                return
            await self.cycle()
        raise AssertionError(f"not drained: {len(self.entries)} entries, "
                             f"{len(self.reserved)} reserved")

    # Model views
    def pending_lines(self):
        return {entry.laddr for entry in self.entries if not entry.b}

    def lines_held(self):
        return sum(1 for entry in self.entries if entry.w_beats < BEATS)

    def new_request(self):
        rng = self.rng
        if self.cfg.lines:
            laddr = rng.choice(self.line_pool)
        else:
            laddr = rng.getrandbits(LADDR_W)
        if rng.random() < self.cfg.word_rate:
            word = rng.randrange(32)
            size = rng.choice((4, 8)) // 4
            strb = ((1 << (4 * size)) - 1) << (4 * (word - word % size))
        else:
            strb = rng.getrandbits(128)
        data = rng.getrandbits(1024)
        rsp = rng.getrandbits(RSP_W)
        self.seq += 1
        return Entry(laddr, strb, data, rsp, self.seq)

    # Inputs for this cycle
    def drive(self):
        dut = self.dut
        rng = self.rng
        cfg = self.cfg

        # Push the reservation made PUSH_DELAY cycles ago
        push = None
        if self.reserved and self.reserved[0][0] <= self.now:
            push = self.reserved.popleft()[1]
        self.drive_push = push
        dut.push_valid.value = int(push is not None)
        if push is not None:
            dut.push_laddr.value = push.laddr
            dut.push_strb.value = push.strb
            dut.push_data.value = push.data
            dut.push_rsp.value = push.rsp

        # Lookup of a line that is in use or was in use
        candidates = [entry.laddr for entry in self.entries] + list(self.retired)
        if candidates and rng.random() < 0.8:
            self.lookup = rng.choice(candidates)
        else:
            self.lookup = rng.getrandbits(LADDR_W)
        dut.lookup_laddr.value = self.lookup

        # Acknowledgment taken at random once offered
        head = self.entries[0] if self.entries else None
        self.drive_take = head is not None and head.b and rng.random() < cfg.ack_take
        dut.ack_take.value = int(self.drive_take)

        # Host write model
        dut.awready.value = int(rng.random() < cfg.aw_ready)
        dut.wready.value = int(rng.random() < cfg.w_ready)
        if self.b_current is None and self.b_queue and self.b_queue[0][0] <= self.now:
            if rng.random() >= cfg.b_gap:
                self.b_current = self.b_queue.popleft()[1]
        if self.b_current is None:
            dut.bvalid.value = 0
        else:
            dut.bvalid.value = 1
            dut.bid.value = WRITE_ID
            dut.bresp.value = RESP_SLVERR if self.b_current.err else RESP_OKAY

    # Settled values of this cycle
    def sample(self):
        dut = self.dut
        out = {name: int(getattr(dut, name).value) for name in (
            "free", "lookup_hit", "ack_valid", "ack_rsp", "ack_err", "busy", "err_valid",
            "err_cause", "err_addr", "awvalid", "awready", "awid", "awaddr", "awlen", "awsize",
            "awburst", "wvalid", "wready", "wdata", "wstrb", "wlast", "bready")}
        self.check_state(out)
        self.sample_error(out)
        self.sample_ack(out)
        self.sample_aw(out)
        self.sample_w(out)
        self.sample_b(out)
        self.sample_push(out)
        self.reserve(out)

    def check_state(self, out):
        used = len(self.entries)
        assert out["busy"] == int(used > 0), f"busy {out['busy']} with {used} entries"
        held = self.lines_held()
        loaded_last = out["wvalid"] and out["wlast"]
        bound = min(N_ENTRY - used, N_LINE - held + int(loaded_last))
        assert out["free"] <= bound, f"free {out['free']} over {bound} ({used} used, {held} lines)"
        if held == 0:
            assert out["free"] == min(N_ENTRY - used, N_LINE), f"free {out['free']} at rest"
        hit = int(self.lookup in self.pending_lines())
        assert out["lookup_hit"] == hit, f"lookup {self.lookup:#x}: hit {out['lookup_hit']}"
        if hit:
            waiting = any(entry.laddr == self.lookup and entry.w_beats == BEATS
                          for entry in self.entries if not entry.b)
            self.stats["hit_waiting" if waiting else "hit_queued"] += 1
        elif self.lookup in self.retired:
            self.stats["miss_after_b"] += 1
        head = self.entries[0] if self.entries else None
        assert out["ack_valid"] == int(head is not None and head.b), (
            f"ack_valid {out['ack_valid']} for head {head}")
        self.stats["max_used"] = max(self.stats["max_used"], used)
        waiting_b = sum(1 for entry in self.entries if entry.w_beats == BEATS and not entry.b)
        self.stats["max_waiting_b"] = max(self.stats["max_waiting_b"], waiting_b)

    def sample_error(self, out):
        expected = self.err_due
        self.err_due = None
        if expected is None:
            assert not out["err_valid"], "error event without an error B"
            return
        assert out["err_valid"], "error B gave no event"
        assert out["err_cause"] == ERR_HOST_WR, out["err_cause"]
        assert out["err_addr"] == expected << 7, f"error address {out['err_addr']:#x}"
        self.stats["err"] += 1

    def sample_ack(self, out):
        if not self.drive_take:
            if out["ack_valid"]:
                self.stats["ack_held"] += 1
            return
        head = self.entries.popleft()
        self.aw_next -= 1
        self.w_entry -= 1
        assert out["ack_rsp"] == head.rsp, f"ack {head.seq}: response fields differ"
        assert out["ack_err"] == int(head.err), f"ack {head.seq}: err {out['ack_err']}"
        self.retired.add(head.laddr)
        if len(self.retired) > 16:
            self.retired.pop()
        self.stats["ack"] += 1

    def sample_aw(self, out):
        if not out["awvalid"]:
            return
        if not out["awready"]:
            self.stats["aw_stall"] += 1
            return
        assert self.aw_next < len(self.entries), "AW with no pushed entry left"
        entry = self.entries[self.aw_next]
        assert out["awid"] == WRITE_ID, f"AWID {out['awid']:#x}"
        assert out["awaddr"] == entry.laddr << 7, f"AW {out['awaddr']:#x} for {entry.seq}"
        assert (out["awlen"], out["awsize"], out["awburst"]) == (3, 5, 1), "AW fields"
        entry.aw = True
        self.aw_next += 1

    def sample_w(self, out):
        if not out["wvalid"]:
            return
        if not out["wready"]:
            self.stats["w_stall"] += 1
            return
        assert self.w_entry < len(self.entries), "W beat with no entry left"
        entry = self.entries[self.w_entry]
        assert entry.aw, f"W of entry {entry.seq} before its AW"
        beat = entry.w_beats
        assert out["wdata"] == (entry.data >> (256 * beat)) & ((1 << 256) - 1), (
            f"entry {entry.seq} beat {beat} data")
        assert out["wstrb"] == (entry.strb >> (32 * beat)) & 0xFFFFFFFF, (
            f"entry {entry.seq} beat {beat} strobes")
        assert out["wlast"] == int(beat == BEATS - 1), f"WLAST on beat {beat}"
        entry.w_beats += 1
        if entry.w_beats == BEATS:
            self.w_entry += 1
            entry.err = self.rng.random() < self.cfg.err_rate
            latency = self.rng.randint(*self.cfg.b_latency)
            due = max([self.now + latency] + [item[0] for item in self.b_queue])
            self.b_queue.append((due, entry))

    def sample_b(self, out):
        if self.b_current is None or not out["bready"]:
            return
        entry = self.b_current
        assert entry.w_beats == BEATS and not entry.b
        entry.b = True
        if entry.err:
            self.err_due = entry.laddr
        self.b_current = None
        self.stats["b"] += 1

    def sample_push(self, out):
        entry = self.drive_push
        if entry is None:
            return
        self.entries.append(entry)
        assert len(self.entries) <= N_ENTRY, "more entries than the unit holds"
        self.stats["push"] += 1

    def reserve(self, out):
        # This cycle's push shows in o_free only from the next cycle on
        room = out["free"] - len(self.reserved) - int(self.drive_push is not None)
        if self.generating and room > 0 and self.rng.random() < self.cfg.push_rate:
            self.reserved.append((self.now + PUSH_DELAY, self.new_request()))
            if room == 1:
                self.stats["full_push"] += 1


async def start(dut, seed, cfg):
    dut.rst_n.value = 0
    dut.started.value = 1
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    harness = Harness(dut, seed, cfg)
    await harness.reset()
    return harness


@cocotb.test()
async def test_basic(dut):
    """Stores and atomics written through in push order, acknowledged after B."""
    harness = await start(dut, 1, Config(push_rate=0.4))
    await harness.run(3000)
    await harness.drain()
    stats = harness.stats
    assert stats["push"] > 300 and stats["ack"] == stats["push"], stats
    dut._log.info("stats %s", stats)


@cocotb.test()
async def test_backpressure(dut):
    """Random AW, W and B gaps, slow acknowledgments: every entry in use, W order kept."""
    cfg = Config(push_rate=0.9, aw_ready=0.4, w_ready=0.5, b_latency=(10, 120), b_gap=0.3,
                 ack_take=0.3)
    harness = await start(dut, 2, cfg)
    await harness.run(6000)
    await harness.drain()
    stats = harness.stats
    assert stats["max_used"] == 8 and stats["max_waiting_b"] >= 5, stats
    assert stats["aw_stall"] > 100 and stats["w_stall"] > 100 and stats["ack_held"] > 100, stats
    assert stats["full_push"] > 100 and stats["ack"] == stats["push"] > 200, stats
    dut._log.info("stats %s", stats)


@cocotb.test()
async def test_stream(dut):
    """With a ready host and short B latency, a line leaves every 4.5 cycles."""
    cfg = Config(push_rate=1.0, b_latency=(1, 2))
    harness = await start(dut, 3, cfg)
    await harness.run(200)
    start_push = harness.stats["push"]
    await harness.run(2000)
    rate = (harness.stats["push"] - start_push) / 2000
    await harness.drain()
    dut._log.info("write-throughs per cycle %.3f, stats %s", rate, harness.stats)
    # Two lines in nine cycles, from the reservation to the last W beat
    assert rate >= 0.22, rate


@cocotb.test()
async def test_errors(dut):
    """Error responses set the acknowledgment's error bit and raise HOST_WR with the line."""
    cfg = Config(push_rate=0.6, w_ready=0.7, b_latency=(5, 40), err_rate=0.3, ack_take=0.6)
    harness = await start(dut, 4, cfg)
    await harness.run(4000)
    await harness.drain()
    stats = harness.stats
    assert stats["err"] > 50 and stats["ack"] == stats["push"], stats
    dut._log.info("stats %s", stats)


@cocotb.test()
async def test_lookup(dut):
    """Lookups hit queued entries and entries waiting for B, and miss once B is back."""
    cfg = Config(push_rate=0.5, aw_ready=0.5, w_ready=0.6, b_latency=(20, 60), lines=6,
                 ack_take=0.7)
    harness = await start(dut, 5, cfg)
    await harness.run(5000)
    await harness.drain()
    stats = harness.stats
    assert stats["hit_queued"] > 200 and stats["hit_waiting"] > 200, stats
    assert stats["miss_after_b"] > 200, stats
    dut._log.info("stats %s", stats)


@cocotb.test()
async def test_reset(dut):
    """Reset in mid-traffic drops everything, and clean traffic follows."""
    cfg = Config(push_rate=0.8, aw_ready=0.6, w_ready=0.6, b_latency=(10, 80), b_gap=0.2,
                 ack_take=0.5, err_rate=0.1)
    harness = await start(dut, 6, cfg)
    for round_index in range(4):
        await harness.run(500 + 97 * round_index)
        assert harness.entries, "no traffic at reset"
        await harness.reset(1 + round_index)
    before = harness.stats["ack"]
    await harness.run(2000)
    await harness.drain()
    assert harness.stats["ack"] - before > 100, harness.stats
    dut._log.info("stats %s", harness.stats)
