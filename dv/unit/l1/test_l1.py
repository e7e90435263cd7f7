"""Unit tests for the L1 tile against a behavioural crossbar and L2.

The model applies every store and atomic in CU acceptance order, so each load
must return the bytes the memory held when the tile accepted it. Releases and
acquires are checked against the scope rules as they complete.
"""

import os
import random
from collections import defaultdict, deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from sizes import package_sizes

OP_LOAD, OP_STORE, OP_ATOMIC, OP_FENCE = 0, 1, 2, 3
SCOPE_WG, SCOPE_DEVICE, SCOPE_SYSTEM = 0, 1, 2
SEM_RELAXED, SEM_ACQUIRE, SEM_RELEASE, SEM_ACQ_REL = 0, 1, 2, 3
AOP_ADD, AOP_XCHG = 0, 8
ERR_MALFORMED = 1
SIZES = package_sizes()
N_WARP = SIZES["N_WARP"]
L1_MSHRS = SIZES["L1_MSHRS"]
L1_MERGE = SIZES["L1_MERGE"]
N_BANK = 4
XREQ_DEPTH = SIZES["XREQ_DEPTH"]
RELEASE_SEMS = (SEM_RELEASE, SEM_ACQ_REL)
ACQUIRE_SEMS = (SEM_ACQUIRE, SEM_ACQ_REL)


def bank_of(laddr):
    fold = 0
    for pair in range(33 // 2):
        fold ^= (laddr >> (2 * pair)) & 3
    return fold ^ ((laddr >> 32) & 1)


def warp_key(warp, tag, avoid=()):
    """Key of a test's warp in a build with fewer warps. A warp past the last one
    folds into the warps there are, other than those in `avoid`, and its tag
    moves on, so keys stay distinct."""
    if warp < N_WARP:
        return warp, tag
    free = [other for other in range(N_WARP) if other not in avoid]
    return free[warp % len(free)], tag + 16 * (warp // len(free))


def fold_warp(warp, avoid=()):
    return warp_key(warp, 0, avoid)[0]


def line_addr(laddr):
    return laddr << 7


def half_mask(half):
    return 0b1100 if half else 0b0011


def halves_of(sectors):
    return [half for half in (0, 1) if sectors & half_mask(half)]


class Memory:
    """Byte memory with a fixed pattern for bytes never written."""

    def __init__(self):
        self.lines = {}

    def line(self, laddr):
        if laddr not in self.lines:
            base = laddr * 128
            self.lines[laddr] = bytearray(((base + i) * 2654435761 >> 11) & 0xFF for i in range(128))
        return self.lines[laddr]

    def beat(self, laddr, half):
        return int.from_bytes(self.line(laddr)[64 * half:64 * half + 64], "little")

    def write(self, laddr, half, be, data):
        line = self.line(laddr)
        raw = data.to_bytes(64, "little")
        for byte in range(64):
            if (be >> byte) & 1:
                line[64 * half + byte] = raw[byte]


def apply_atomic(mem, laddr, half, be, data, aop, asize):
    """Perform one atomic and return the old word placed in a beat."""
    width = 8 if asize else 4
    offset = (be & -be).bit_length() - 1
    line = mem.line(laddr)
    base = 64 * half + offset
    old = int.from_bytes(line[base:base + width], "little")
    operand = (data >> (8 * offset)) & ((1 << (8 * width)) - 1)
    if aop == AOP_ADD:
        new = (old + operand) & ((1 << (8 * width)) - 1)
    elif aop == AOP_XCHG:
        new = operand
    else:
        raise ValueError(aop)
    line[base:base + width] = new.to_bytes(width, "little")
    return old << (8 * offset), offset, width


class Request:
    def __init__(self, warp, tag, op, laddr, sectors, scope=SCOPE_WG, sem=SEM_RELAXED,
                 aop=0, asize=0, beats=None, kind="ok", cause_addr=None):
        self.warp = warp
        self.tag = tag
        self.op = op
        self.laddr = laddr
        self.sectors = sectors
        self.scope = scope
        self.sem = sem
        self.aop = aop
        self.asize = asize
        self.beats = beats or [(0, 1, 0, 0)]
        self.kind = kind
        self.addr = line_addr(laddr) if cause_addr is None else cause_addr
        # A load that waits on a fetch the L2 fails
        self.fails = False
        # Scope bookkeeping: acceptance order, epoch and the cycles of each step
        self.seq = None
        self.accepted = None
        self.epoch = None
        self.sent = None
        self.taken = None
        self.done = None
        self.ordered = None

    @property
    def release(self):
        return self.kind == "ok" and self.op != OP_LOAD and self.sem in RELEASE_SEMS

    @property
    def far_acquire(self):
        return (self.kind == "ok" and self.op != OP_STORE and self.sem in ACQUIRE_SEMS
                and self.scope != SCOPE_WG)

    @property
    def blocking(self):
        """The CU contract: nothing more from the warp until this response."""
        return self.op == OP_FENCE or (self.op != OP_STORE and self.sem in ACQUIRE_SEMS)


class Env:
    def __init__(self, dut, seed=1, latency=(4, 30), take_prob=0.9, gap_prob=0.1, sys_delay=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.mem = Memory()
        self.shadow = Memory()
        self.latency = latency
        self.take_prob = take_prob
        self.gap_prob = gap_prob
        self.poison = set()
        self.fail = {}
        # Share of fetches that fail as one error beat. Which fetch a load
        # waits on is up to the tile, so a workgroup load may then return its
        # bytes or one error beat, but never other bytes.
        self.fail_rate = 0.0
        self.failed_fetches = 0
        self.cu_queue = deque()
        self.current = None
        self.cu_beat = 0
        self.presenting = False
        self.expect = {}
        self.err_events = deque()
        self.voq = [deque() for _ in range(N_BANK)]
        self.bank_beats = [[] for _ in range(N_BANK)]
        self.bank_allow = {}
        self.grant_mask = 0
        self.head_new = True
        self.bank_queues = [deque() for _ in range(N_BANK)]
        self.bank_time = [0] * N_BANK
        self.late = {}
        self.late_queue = []
        self.rsp_current = None
        self.rsp_stall = 0
        self.rsp_stall_max = 0
        self.xreq_beats = 0
        self.cycle = 0
        self.fills = []
        self.sent_log = []
        self.responses = 0
        self.hold_cycles = 0
        self.hold_err_cycles = 0
        self.direct_err_beats = 0
        self.stall_cycles = 0
        self.errors = []
        # Scope model
        self.seq = 0
        self.live = {}
        self.history = defaultdict(list)
        self.ordering_points = defaultdict(list)
        self.epoch = [0] * N_WARP
        self.blocked = {}
        self.sys_delay = sys_delay
        self.sys_wait = 0
        self.sys_events = []
        self.flash_cycles = []
        self.release_wait_max = 0
        self.release_waits = []
        self.park_issues = []
        # Response beats offered to the CU port: first cycle seen, and the
        # wait of each one that left, as (source, warp, tag, half, offered, left)
        self.offers = {}
        self.port_waits = []

    # Stimulus
    def free_key(self, warp=None):
        while True:
            key = (self.rng.randrange(N_WARP) if warp is None else warp, self.rng.randrange(256))
            queued = any((r.warp, r.tag) == key for r in self.cu_queue)
            current = self.current is not None and (self.current.warp, self.current.tag) == key
            if key not in self.expect and not queued and not current:
                return key

    def send(self, req):
        self.cu_queue.append(req)
        return req

    def load(self, laddr, sectors, scope=SCOPE_WG, key=None, sem=SEM_RELAXED, fails=False):
        warp, tag = key or self.free_key()
        req = Request(warp, tag, OP_LOAD, laddr, sectors, scope=scope, sem=sem)
        req.fails = fails
        return self.send(req)

    def store(self, laddr, sectors, fill_be=None, sem=SEM_RELAXED, key=None, scope=SCOPE_WG):
        warp, tag = key or self.free_key()
        beats = []
        halves = halves_of(sectors)
        for index, half in enumerate(halves):
            lanes = 0
            for sector in (0, 1):
                if sectors & (1 << (2 * half + sector)):
                    lanes |= ((1 << 32) - 1) << (32 * sector)
            be = lanes if fill_be is None else fill_be & lanes
            data = self.rng.getrandbits(512)
            beats.append((half, int(index == len(halves) - 1), be, data))
        return self.send(Request(warp, tag, OP_STORE, laddr, sectors, scope=scope, sem=sem,
                                 beats=beats))

    def atomic(self, laddr, sector, word, aop=AOP_ADD, asize=0, key=None, sem=SEM_RELAXED,
               scope=SCOPE_WG):
        warp, tag = key or self.free_key()
        width = 8 if asize else 4
        half = sector >> 1
        offset = 32 * (sector & 1) + width * word
        be = ((1 << width) - 1) << offset
        data = self.rng.getrandbits(512)
        return self.send(Request(warp, tag, OP_ATOMIC, laddr, 1 << sector, aop=aop, asize=asize,
                                 scope=scope, sem=sem, beats=[(half, 1, be, data)]))

    def fence(self, sem, scope=SCOPE_DEVICE, key=None):
        warp, tag = key or self.free_key()
        return self.send(Request(warp, tag, OP_FENCE, 0, 0, scope=scope, sem=sem))

    def hold_bank(self, bank, allow=0):
        """Let the bank take only `allow` more requests from this tile."""
        self.bank_allow[bank] = allow

    def free_bank(self, bank):
        self.bank_allow.pop(bank, None)

    def fail_fills(self, laddr, outcomes):
        """Answer the next fetches of the line in turn, each with one error beat where
        its outcome is true."""
        self.fail[laddr] = deque(outcomes)

    def delay_fill(self, laddr, cycles):
        """Return the next fill of the line `cycles` late, behind younger responses of its bank."""
        self.late[laddr] = cycles

    # Cycle loop
    async def run(self, cycles=None, until_idle=True, limit=200000, until=None):
        start = self.cycle
        while True:
            await FallingEdge(self.dut.i_clk)
            self.step()
            if self.errors:
                raise AssertionError("; ".join(self.errors[:5]))
            if cycles is not None and self.cycle - start >= cycles:
                return
            if until is not None and until():
                return
            if until_idle and cycles is None and until is None and self.idle():
                return
            if self.cycle - start > limit:
                raise AssertionError(f"no progress, {len(self.expect)} requests outstanding")

    def idle(self):
        return (not self.cu_queue and self.current is None and not self.expect
                and not any(self.voq) and not any(self.bank_queues) and not self.late_queue
                and self.rsp_current is None and not self.err_events)

    def step(self):
        dut = self.dut
        self.cycle += 1
        self.monitor_rsp()
        self.monitor_offers()
        self.monitor_err()
        self.monitor_scope()
        self.drive_cu()
        self.serve_xreq()
        self.drive_xrsp()
        if int(dut.o_hold_busy.value):
            self.hold_cycles += 1
        if int(dut.o_hold_err.value):
            self.hold_err_cycles += 1
        if int(dut.o_direct_err.value):
            self.direct_err_beats += 1

    def pick(self):
        seen = set()
        for index, req in enumerate(self.cu_queue):
            if req.warp not in seen and req.warp not in self.blocked:
                del self.cu_queue[index]
                return req
            seen.add(req.warp)
        return None

    def drive_cu(self):
        dut = self.dut
        ready = int(dut.o_cu_req_ready.value)
        if self.current is None:
            self.current = self.pick()
        if self.current is None or (not self.presenting and self.rng.random() < self.gap_prob):
            dut.i_cu_req_valid.value = 0
            return
        req = self.current
        half, last, be, data = req.beats[self.cu_beat]
        dut.i_cu_req_valid.value = 1
        dut.i_cu_req_warp.value = req.warp
        dut.i_cu_req_tag.value = req.tag
        dut.i_cu_req_op.value = req.op
        dut.i_cu_req_aop.value = req.aop
        dut.i_cu_req_asize.value = req.asize
        dut.i_cu_req_scope.value = req.scope
        dut.i_cu_req_sem.value = req.sem
        dut.i_cu_req_addr.value = line_addr(req.laddr)
        dut.i_cu_req_sectors.value = req.sectors
        dut.i_cu_req_half.value = half
        dut.i_cu_req_last.value = last
        dut.i_cu_req_be.value = be
        dut.i_cu_req_data.value = data
        self.presenting = not ready
        if not ready:
            self.stall_cycles += 1
            return
        self.cu_beat += 1
        if self.cu_beat == len(req.beats):
            self.cu_beat = 0
            self.current = None
            self.accept(req)

    def accept(self, req):
        key = (req.warp, req.tag)
        if key in self.expect:
            self.errors.append(f"test reused key {key}")
        req.seq = self.seq
        req.accepted = self.cycle
        self.seq += 1
        if req.blocking:
            self.blocked[req.warp] = req
        if req.kind != "ok":
            self.expect[key] = deque([("err", None)])
            if req.kind == "malformed":
                self.err_events.append(req.addr)
            return
        self.live[key] = req
        self.history[req.warp].append(req)
        if req.release:
            self.epoch[req.warp] ^= 1
        if req.op in (OP_STORE, OP_ATOMIC):
            req.epoch = self.epoch[req.warp]
        if req.op == OP_FENCE:
            self.expect[key] = deque([("fence", None)])
        elif req.op == OP_LOAD and (req.laddr in self.poison or req.fails):
            self.expect[key] = deque([("err", None)])
        elif req.op == OP_LOAD:
            beats = deque()
            poisoned = None if self.fail_rate and req.scope == SCOPE_WG else False
            for half in halves_of(req.sectors):
                beats.append(("load", (half, self.shadow.beat(req.laddr, half),
                                       req.sectors & half_mask(half), poisoned)))
            self.expect[key] = beats
        elif req.op == OP_STORE:
            for half, _, be, data in req.beats:
                self.shadow.write(req.laddr, half, be, data)
            self.expect[key] = deque([("ack", None)])
        else:
            half, _, be, data = req.beats[0]
            old, offset, width = apply_atomic(self.shadow, req.laddr, half, be, data,
                                              req.aop, req.asize)
            self.expect[key] = deque([("atomic", (half, old, offset, width))])

    # Scope model: ordering points and the checks on them
    def order_point(self, req, cycle, stores):
        """A release (stores=True) or far acquire has completed at `cycle`."""
        req.ordered = cycle
        for older in self.history[req.warp]:
            if older.seq >= req.seq:
                break
            if stores and older.op in (OP_STORE, OP_ATOMIC):
                if older.done is None or older.done >= cycle:
                    self.errors.append(f"cycle {cycle}: release {req.warp}/{req.tag} completed "
                                       f"before the acknowledgment of {older.warp}/{older.tag}")
            if older.op == OP_LOAD and older.sent is not None:
                if older.taken is None or older.taken >= cycle:
                    self.errors.append(f"cycle {cycle}: {req.warp}/{req.tag} completed before "
                                       f"load {older.warp}/{older.tag} was granted")
        self.ordering_points[req.warp].append((req, stores))

    def check_late(self, req, cycle, what):
        for point, stores in self.ordering_points[req.warp]:
            if point.seq > req.seq and point.ordered <= cycle and (stores or req.op == OP_LOAD):
                self.errors.append(f"cycle {cycle}: {what} of {req.warp}/{req.tag} after the "
                                   f"younger {point.warp}/{point.tag} completed")

    def monitor_scope(self):
        dut = self.dut
        if int(dut.o_flash.value):
            self.flash_cycles.append(self.cycle)
        if int(dut.o_release_valid.value):
            self.release_waits.append(int(dut.o_release_wait.value))
            self.release_wait_max = max(self.release_wait_max, self.release_waits[-1])
        if int(dut.o_park_done.value):
            self.park_issues.append((self.cycle, int(dut.o_park_warp.value)))
        done = 0
        if int(dut.o_sys_acq_req.value):
            if self.sys_wait == 0:
                self.sys_events.append((self.cycle, "req"))
            self.sys_wait += 1
            if self.sys_wait > self.sys_delay:
                done = 1
                self.sys_wait = 0
                self.sys_events.append((self.cycle, "done"))
        dut.i_sys_acq_done.value = done

    def monitor_rsp(self):
        dut = self.dut
        if not int(dut.o_cu_rsp_valid.value):
            return
        self.responses += 1
        key = (int(dut.o_cu_rsp_warp.value), int(dut.o_cu_rsp_tag.value))
        half = int(dut.o_cu_rsp_half.value)
        for source in ("xrsp", "line"):
            offered = self.offers.pop((source, *key, half), None)
            if offered is not None:
                self.port_waits.append((source, *key, half, offered, self.cycle))
        err = int(dut.o_cu_rsp_err.value)
        last = int(dut.o_cu_rsp_last.value)
        data = int(dut.o_cu_rsp_data.value)
        if key not in self.expect:
            self.errors.append(f"cycle {self.cycle}: response for idle key {key}")
            return
        beats = self.expect[key]
        # Either the bytes or one error beat
        if err and beats[0][0] == "load" and beats[0][1][3] is None:
            beats.clear()
            beats.append(("err", None))
        kind, info = beats.popleft()
        if not beats:
            del self.expect[key]
            self.finish(key)
        final = not beats
        if last != int(final):
            self.errors.append(f"cycle {self.cycle}: key {key} last={last}, expected {int(final)}")
        if kind == "err":
            if not err:
                self.errors.append(f"cycle {self.cycle}: key {key} expected an error response")
        elif kind in ("ack", "fence"):
            if err:
                self.errors.append(f"cycle {self.cycle}: key {key} {kind} with error")
        elif kind == "atomic":
            ahalf, old, offset, width = info
            mask = ((1 << (8 * width)) - 1) << (8 * offset)
            if err or half != ahalf or (data & mask) != old:
                self.errors.append(f"cycle {self.cycle}: key {key} atomic returned "
                                   f"{(data & mask) >> (8 * offset):#x}, expected {old >> (8 * offset):#x}")
        else:
            ehalf, expected, sectors, poisoned = info
            if half != ehalf:
                self.errors.append(f"cycle {self.cycle}: key {key} half {half}, expected {ehalf}")
            poisoned = bool(poisoned)
            if err != int(poisoned):
                self.errors.append(f"cycle {self.cycle}: key {key} err={err}, expected {int(poisoned)}")
            if not poisoned:
                mask = 0
                for sector in (0, 1):
                    if sectors & (1 << (2 * ehalf + sector)):
                        mask |= ((1 << 256) - 1) << (256 * sector)
                if (data & mask) != (expected & mask):
                    self.errors.append(f"cycle {self.cycle}: key {key} load data mismatch "
                                       f"half {half} sectors {sectors:#x}")

    def monitor_offers(self):
        dut = self.dut
        for source in ("xrsp", "line"):
            if int(getattr(dut, f"o_{source}_offer").value):
                beat = (source, int(getattr(dut, f"o_{source}_offer_warp").value),
                        int(getattr(dut, f"o_{source}_offer_tag").value),
                        int(getattr(dut, f"o_{source}_offer_half").value))
                self.offers.setdefault(beat, self.cycle)

    def finish(self, key):
        warp = key[0]
        blocker = self.blocked.get(warp)
        if blocker is not None and (blocker.warp, blocker.tag) == key:
            del self.blocked[warp]
        req = self.live.pop(key, None)
        if req is None:
            return
        req.done = self.cycle
        if req.op == OP_FENCE:
            if req.release or req.far_acquire:
                self.order_point(req, self.cycle, stores=req.release)
        elif req.op in (OP_STORE, OP_ATOMIC):
            self.check_late(req, self.cycle, "acknowledgment")

    def monitor_err(self):
        dut = self.dut
        if not int(dut.o_err_valid.value):
            return
        addr = int(dut.o_err_addr.value)
        cause = int(dut.o_err_cause.value)
        if not self.err_events:
            self.errors.append(f"cycle {self.cycle}: unexpected error event {addr:#x}")
            return
        expected = self.err_events.popleft()
        if cause != ERR_MALFORMED or addr != expected:
            self.errors.append(f"cycle {self.cycle}: error event {cause} {addr:#x}, expected {expected:#x}")

    # Behavioural crossbar and L2: one queue per bank, grants one cycle after the take
    def bank_takes(self, bank):
        allow = self.bank_allow.get(bank)
        if allow is not None and allow <= 0:
            return False
        return self.rng.random() < self.take_prob

    def serve_xreq(self):
        dut = self.dut
        dut.i_xreq_grant.value = self.grant_mask
        self.grant_mask = 0
        for bank in range(N_BANK):
            if self.voq[bank] and self.bank_takes(bank):
                beat = self.voq[bank].popleft()
                self.bank_beats[bank].append(beat)
                if beat["last"]:
                    beats, self.bank_beats[bank] = self.bank_beats[bank], []
                    self.grant_mask |= 1 << bank
                    if bank in self.bank_allow:
                        self.bank_allow[bank] -= 1
                    self.perform(bank, beats)
        ready = [int(len(queue) < XREQ_DEPTH) for queue in self.voq]
        dut.i_xreq_ready.value = sum(bit << bank for bank, bit in enumerate(ready))
        if not int(dut.o_xreq_valid.value):
            return
        bank = int(dut.o_xreq_bank.value)
        beat = {name: int(getattr(dut, "o_xreq_" + name).value)
                for name in ("warp", "tag", "fill", "mshr", "epoch", "op", "aop", "asize", "scope",
                             "sem", "laddr", "sectors", "half", "last", "be", "data")}
        if self.head_new and self.xreq_beats == 0:
            self.on_sent(bank, beat)
        self.head_new = False
        if not ready[bank]:
            return
        self.head_new = True
        self.xreq_beats = 0 if beat["last"] else self.xreq_beats + 1
        if bank != bank_of(beat["laddr"]):
            self.errors.append(f"cycle {self.cycle}: request for line {beat['laddr']:#x} sent to bank {bank}")
        self.voq[bank].append(beat)

    def on_sent(self, bank, beat):
        self.sent_log.append((self.cycle, beat["warp"], beat["tag"], beat["op"], beat["laddr"]))
        req = self.live.get((beat["warp"], beat["tag"]))
        if req is None or req.sent is not None:
            return
        req.sent = self.cycle
        if beat["op"] in (OP_STORE, OP_ATOMIC):
            if beat["epoch"] != req.epoch:
                self.errors.append(f"cycle {self.cycle}: {req.warp}/{req.tag} carries epoch "
                                   f"{beat['epoch']}, expected {req.epoch}")
            if req.release:
                self.order_point(req, self.cycle, stores=True)

    def perform(self, bank, beats):
        head = beats[0]
        laddr = head["laddr"]
        ident = dict(warp=head["warp"], tag=head["tag"], fill=head["fill"], mshr=head["mshr"],
                     op=head["op"], epoch=head["epoch"])
        req = self.live.get((head["warp"], head["tag"]))
        if req is not None and req.taken is None:
            req.taken = self.cycle
            if req.op == OP_LOAD:
                self.check_late(req, self.cycle, "grant")
        out = []
        if head["op"] == OP_LOAD:
            if head["fill"]:
                self.fills.append((self.cycle, laddr, head["sectors"], head["mshr"]))
            poisoned = laddr in self.poison
            halves = halves_of(head["sectors"])
            if poisoned and (not head["fill"] or self.rng.random() < 0.5):
                halves = halves[:1]
            if head["fill"] and self.fail_rate and self.rng.random() < self.fail_rate:
                poisoned = True
                halves = halves[:1]
                self.failed_fetches += 1
            if head["fill"] and self.fail.get(laddr):
                poisoned = self.fail[laddr].popleft()
                if poisoned:
                    halves = halves[:1]
            for index, half in enumerate(halves):
                data = self.rng.getrandbits(512) if poisoned else self.mem.beat(laddr, half)
                out.append(dict(ident, half=half, err=int(poisoned),
                                last=int(index == len(halves) - 1), data=data))
        elif head["op"] == OP_STORE:
            for beat in beats:
                self.mem.write(laddr, beat["half"], beat["be"], beat["data"])
            out.append(dict(ident, half=0, err=0, last=1, data=self.rng.getrandbits(512)))
        elif head["op"] == OP_ATOMIC:
            old, _, _ = apply_atomic(self.mem, laddr, head["half"], head["be"], head["data"],
                                     head["aop"], head["asize"])
            out.append(dict(ident, half=head["half"], err=0, last=1, data=old))
        else:
            self.errors.append(f"cycle {self.cycle}: unexpected crossbar op {head['op']}")
        if head["op"] == OP_LOAD and head["fill"] and laddr in self.late:
            when = self.cycle + self.late.pop(laddr)
            self.late_queue.extend((when, beat) for beat in out)
            return
        when = max(self.bank_time[bank], self.cycle + self.rng.randint(*self.latency))
        self.bank_time[bank] = when
        for beat in out:
            self.bank_queues[bank].append((when, beat))

    def drive_xrsp(self):
        dut = self.dut
        if self.rsp_current is None and self.late_queue and self.late_queue[0][0] <= self.cycle:
            self.rsp_current = self.late_queue.pop(0)[1]
        if self.rsp_current is None:
            ready_banks = [bank for bank in range(N_BANK)
                           if self.bank_queues[bank] and self.bank_queues[bank][0][0] <= self.cycle]
            if ready_banks:
                bank = self.rng.choice(ready_banks)
                self.rsp_current = self.bank_queues[bank].popleft()[1]
        ready = int(dut.o_xrsp_ready.value)
        self.rsp_stall = 0 if ready else self.rsp_stall + 1
        self.rsp_stall_max = max(self.rsp_stall_max, self.rsp_stall)
        if self.rsp_current is None:
            dut.i_xrsp_valid.value = 0
            return
        beat = self.rsp_current
        dut.i_xrsp_valid.value = 1
        for name in ("warp", "tag", "fill", "mshr", "epoch", "op", "half", "err", "last", "data"):
            getattr(dut, "i_xrsp_" + name).value = beat[name]
        if ready:
            self.rsp_current = None


async def start(dut, seed=1, **kwargs):
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    env = Env(dut, seed=seed, **kwargs)
    dut.i_rst_n.value = 0
    dut.i_init_done.value = 0
    dut.i_cu_req_valid.value = 0
    dut.i_xrsp_valid.value = 0
    dut.i_xreq_ready.value = 0
    dut.i_xreq_grant.value = 0
    dut.i_sys_acq_done.value = 0
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    for _ in range(5):
        await RisingEdge(dut.i_clk)
        assert not int(dut.o_cu_req_ready.value), "request port ready before init done"
    dut.i_init_done.value = 1
    return env


def fills_for(env, laddr):
    return [fill for fill in env.fills if fill[1] == laddr]


@cocotb.test()
async def test_hit_after_miss(dut):
    env = await start(dut)
    line = 0x1234
    env.load(line, 0b1111)
    await env.run()
    assert len(fills_for(env, line)) == 1
    env.load(line, 0b0110)
    env.load(line, 0b1000)
    await env.run()
    assert len(fills_for(env, line)) == 1, "resident line fetched again"
    env.load(line, 0b0001, scope=SCOPE_DEVICE)
    await env.run()
    assert len(fills_for(env, line)) == 1, "device load allocated"
    env.load(line, 0b0011)
    await env.run()
    assert len(fills_for(env, line)) == 2, "device load did not invalidate"
    assert fills_for(env, line)[-1][2] == 0b0001, "refetch should cover the invalidated sector only"


@cocotb.test()
async def test_store_invalidates(dut):
    env = await start(dut)
    line = 0x40
    env.load(line, 0b1111)
    await env.run()
    env.store(line, 0b0110)
    env.load(line, 0b1111)
    env.atomic(line, 3, 2, aop=AOP_ADD)
    env.atomic(line, 0, 1, aop=AOP_XCHG, asize=1)
    env.load(line, 0b1001)
    await env.run()
    fills = fills_for(env, line)
    assert [fill[2] for fill in fills] == [0b1111, 0b0110, 0b1001], fills


@cocotb.test()
async def test_merge_eight(dut):
    env = await start(dut, latency=(200, 200))
    line = 0x777
    for warp in range(L1_MERGE + 2):
        env.load(line, 0b0001, key=warp_key(warp, warp))
    await env.run()
    fills = fills_for(env, line)
    assert len(fills) == 1, f"expected one fetch, got {fills}"
    assert env.stall_cycles > 0, "merges past the merge list should stall"


@cocotb.test()
async def test_stale_and_holding(dut):
    env = await start(dut, latency=(60, 60))
    line = 0x2A5
    for warp in range(min(8, L1_MERGE)):
        env.load(line, 0b0011, key=warp_key(warp, 1))
    env.store(line, 0b0001, key=warp_key(20, 2))
    env.load(line, 0b0011, key=warp_key(21, 3))
    # The younger fill returns right behind the older one, while it replays
    await env.run(until=lambda: env.fills, limit=500)
    env.latency = (1, 1)
    await env.run()
    fills = fills_for(env, line)
    assert len(fills) == 2, fills
    assert fills[0][3] != fills[1][3], "a stale MSHR took a new merge"
    assert env.hold_cycles > 0, "younger fill never waited in the holding buffer"
    env.load(line, 0b0010)
    await env.run()
    assert len(fills_for(env, line)) == 2, "the younger fill was not installed"


@cocotb.test()
async def test_two_blocked_fills(dut):
    env = await start(dut, latency=(20, 20))
    # Chain of three MSHRs on one line whose head fill returns last. The middle
    # fill waits in the holding buffer, and the tail fill must not stall the
    # response port in front of the head fill.
    line = 0x1C3
    env.delay_fill(line, 300)
    env.load(line, 0b0011, key=(0, 1))
    env.store(line, 0b0001, key=(1, 1))
    env.load(line, 0b0011, key=(2, 1))
    env.store(line, 0b0001, key=(3, 1))
    env.load(line, 0b0011, key=(4, 1))
    await env.run(limit=2000)
    fills = fills_for(env, line)
    assert len(fills) == 3, fills
    assert env.hold_cycles > 0, "no fill waited in the holding buffer"
    # The same with the two blocked MSHRs on lines of different sets
    lines = (0x2C4, 0x3D5)
    for index, other in enumerate(lines):
        env.delay_fill(other, 300)
        env.load(other, 0b0011, key=warp_key(10 + index, 1))
        env.store(other, 0b0001, key=warp_key(12 + index, 1))
        env.load(other, 0b0011, key=warp_key(14 + index, 1))
    await env.run(limit=2000)
    assert all(len(fills_for(env, other)) == 2 for other in lines), env.fills


@cocotb.test()
async def test_fill_port_with_held_bank(dut):
    env = await start(dut, latency=(60, 60), gap_prob=0.0)
    # The head of a chain waits to replay behind a store that holds P1 for a
    # full crossbar request queue. Fills of the chain must still pass the
    # response port, because in the system the held bank may be waiting for it.
    line, other = 0x4E1, 0x4E2
    env.hold_bank(bank_of(other))
    env.load(line, 0b0011, key=warp_key(20, 1))
    env.store(line, 0b0001, key=warp_key(21, 1))
    env.load(line, 0b0011, key=warp_key(22, 1))
    env.store(line, 0b0001, key=warp_key(23, 1))
    env.load(line, 0b0011, key=warp_key(24, 1))
    for warp in range(25, 35):
        env.store(other, 0b0001, key=warp_key(warp, 1))
    await env.run(cycles=300, until_idle=False)
    env.free_bank(bank_of(other))
    await env.run(limit=2000)
    assert len(fills_for(env, line)) == 3, env.fills
    assert env.rsp_stall_max <= 4, f"response port stalled for {env.rsp_stall_max} cycles"


def lines_apart(count, base, avoid=()):
    """Lines from base on, one per bank, skipping the banks in avoid."""
    found, banks = [], set(avoid)
    laddr = base
    while len(found) < count:
        if bank_of(laddr) not in banks:
            found.append(laddr)
            banks.add(bank_of(laddr))
        laddr += 1
    return found


def same_data_release(env, laddr, sectors, warp):
    """A store-release that writes the bytes the memory already holds. The model
    applies a store as the tile accepts it, while the L2 sees a parked release
    only when it issues, so loads of other warps that pass it can only be
    checked when both agree."""
    beats = []
    halves = halves_of(sectors)
    for index, half in enumerate(halves):
        be = 0
        for sector in (0, 1):
            if sectors & (1 << (2 * half + sector)):
                be |= ((1 << 32) - 1) << (32 * sector)
        beats.append((half, int(index == len(halves) - 1), be, env.mem.beat(laddr, half)))
    _, tag = env.free_key(warp=warp)
    return env.send(Request(warp, tag, OP_STORE, laddr, sectors, sem=SEM_RELEASE, beats=beats))


@cocotb.test()
async def test_parked_release_refreshes(dut):
    env = await start(dut, latency=(20, 20))
    # A store-release waits in its parking slot for an older store of its warp.
    # Its acceptance is a refresh point of the sectors it writes, so a later
    # load of another warp must not hit the copy of them fetched before it.
    line, other = 0x5A1, 0x5A2
    env.load(line, 0b1111, key=(1, 1))
    await env.run()
    env.hold_bank(bank_of(other))
    env.store(other, 0b0001, key=(2, 1))
    release = same_data_release(env, line, 0b0001, 2)
    env.load(line, 0b0001, key=(3, 1))
    await env.run(cycles=100, until_idle=False)
    assert release.sent is None, "the release did not wait for the older store"
    assert len(fills_for(env, line)) == 2, "a load hit a line older than a parked release"
    env.free_bank(bank_of(other))
    await env.run()


@cocotb.test()
async def test_parked_release_clears_sectors(dut):
    env = await start(dut, latency=(20, 20))
    # Parked releases clear only the sectors they write, a one-beat release of
    # sectors 0 and 1 of one line and a two-beat release of sectors 0 and 3 of
    # another. The other sectors of those lines and every other line still hit.
    stuck = lines_apart(1, 0x611)[0]
    first, second, kept, spare = lines_apart(3, 0x640, avoid=[bank_of(stuck)]) + [0x6A0]
    resident = [first, second, kept, spare]
    for index, laddr in enumerate(resident):
        env.load(laddr, 0b1111, key=(index, 1))
    await env.run()
    assert all(len(fills_for(env, laddr)) == 1 for laddr in resident), env.fills
    flashes = len(env.flash_cycles)

    env.hold_bank(bank_of(stuck))
    parked = (fold_warp(10), fold_warp(11))
    env.store(stuck, 0b0001, key=warp_key(10, 1))
    env.store(stuck, 0b0001, key=warp_key(11, 1))
    releases = [same_data_release(env, first, 0b0011, parked[0]),
                same_data_release(env, second, 0b1001, parked[1])]
    env.load(first, 0b0011, key=warp_key(20, 1, parked))
    env.load(second, 0b1001, key=warp_key(21, 1, parked))
    hits = [env.load(first, 0b1100, key=warp_key(22, 1, parked)),
            env.load(second, 0b0110, key=warp_key(23, 1, parked))]
    for round_ in range(4):
        for index, laddr in enumerate((kept, spare)):
            hits.append(env.load(laddr, 0b1111, key=warp_key(30 + 2 * round_ + index, 1, parked)))
    await env.run(cycles=150, until_idle=False)
    assert all(release.sent is None for release in releases), "a release did not wait"
    assert all(hit.done is not None for hit in hits), "a load of an untouched sector waited"
    assert len(env.flash_cycles) == flashes, "a parked release cleared the whole L1"
    refetched = [fill[2] for fill in fills_for(env, first)[1:]]
    assert refetched == [0b0011], f"sectors refetched for the first release: {refetched}"
    refetched = [fill[2] for fill in fills_for(env, second)[1:]]
    assert refetched == [0b1001], f"sectors refetched for the second release: {refetched}"
    assert len(fills_for(env, kept)) == 1 and len(fills_for(env, spare)) == 1, env.fills

    env.free_bank(bank_of(stuck))
    await env.run()


@cocotb.test()
async def test_parked_release_stales_fetch(dut):
    env = await start(dut, latency=(20, 20))
    # A fetch of the release's line is in flight when the release parks. Its
    # sectors that the release writes become stale, so a later load of them
    # fetches again instead of merging, while its other sectors still take
    # merges, and so does a fetch of another line. The loads behind them keep
    # flowing, which they could not if a merge had found no usable MSHR.
    stuck = lines_apart(1, 0x711)[0]
    line, other, resident = lines_apart(3, 0x740, avoid=[bank_of(stuck)])
    env.load(resident, 0b1111, key=(3, 1))
    await env.run()
    env.hold_bank(bank_of(stuck))
    for laddr in (line, other):
        env.delay_fill(laddr, 400)
    env.load(line, 0b0011, key=(1, 1))
    env.load(other, 0b0011, key=(2, 1))
    await env.run(until=lambda: len(env.fills) == 3, limit=500)

    busy = (1, 2, 3)
    release_warp = fold_warp(10, busy)
    others = busy + (release_warp,)
    env.store(stuck, 0b0001, key=warp_key(10, 1, busy))
    release = same_data_release(env, line, 0b0001, release_warp)
    env.load(line, 0b0001, key=warp_key(20, 1, others))
    env.load(line, 0b0010, key=warp_key(21, 1, others))
    env.load(other, 0b0011, key=warp_key(22, 1, others))
    behind = env.load(resident, 0b1111, key=warp_key(23, 1, others))
    await env.run(cycles=150, until_idle=False)
    assert release.sent is None, "the release did not wait for the older store"
    assert behind.done is not None, "the loads behind the merges did not flow"
    fetches = fills_for(env, line)
    assert [fill[2] for fill in fetches] == [0b0011, 0b0001], \
        f"fetches of the release's line: {fetches}"
    assert fetches[0][3] != fetches[1][3], "the second fetch reused the first MSHR"
    assert len(fills_for(env, other)) == 1, "a fetch of another line was made stale"

    # The first fill installs the sector the release does not write
    env.free_bank(bank_of(stuck))
    await env.run(limit=3000)
    env.load(line, 0b0010, key=warp_key(30, 1, others))
    await env.run()
    assert len(fills_for(env, line)) == 2, "the sector the release does not write was not installed"


@cocotb.test()
async def test_error_fill(dut):
    env = await start(dut)
    line = 0x3C1
    env.poison.add(line)
    for warp in range(4):
        env.load(line, 0b1100, key=(warp, 7))
    await env.run()
    env.load(line, 0b0100)
    await env.run()
    assert len(fills_for(env, line)) == 2, "an error fill was installed"


@cocotb.test()
async def test_error_fill_keeps_valid(dut):
    env = await start(dut, latency=(60, 60))
    # Three MSHRs of one line on one way. The first fetches sector 1 and
    # installs it, the second fetches sectors 0, 1 and 3 and fails as one error
    # beat, and the third fetches sector 2 for a load that parked while the
    # second was blocked and then found sector 1 valid. The failed beat comes
    # back once before the first fill, so it waits in the holding buffer, and
    # once after the first MSHR has retired, so it is written directly.
    for line, first_late, second_late in ((0x2E7, 100, 0), (0x3F8, 0, 150)):
        hold_err, direct_err = env.hold_err_cycles, env.direct_err_beats
        env.fail_fills(line, [False, True])
        if first_late:
            env.delay_fill(line, first_late)
        env.load(line, 0b0010, key=warp_key(2, 1))
        env.load(line, 0b1011, key=warp_key(5, 1), fails=True)
        env.load(line, 0b1010, key=warp_key(1, 1), fails=True)
        env.load(line, 0b0110, key=warp_key(4, 1))
        if second_late:
            await env.run(until=lambda: len(fills_for(env, line)) == 1, limit=500)
            env.delay_fill(line, second_late)
        await env.run(limit=3000)
        fetched = [fill[2] for fill in fills_for(env, line)]
        assert fetched == [0b0010, 0b1011, 0b0100], f"fetches of line {line:#x}: {fetched}"
        if second_late:
            assert env.direct_err_beats > direct_err, "the failed beat was not written directly"
        else:
            assert env.hold_err_cycles > hold_err, "the failed beat did not wait to be drained"

        # Sector 1 still hits with the first fetch's bytes, sectors 0 and 3 are fetched again
        env.load(line, 0b0010)
        env.load(line, 0b0110)
        await env.run()
        env.load(line, 0b1111)
        await env.run()
        fetched = [fill[2] for fill in fills_for(env, line)]
        assert fetched[3:] == [0b1001], f"fetches of line {line:#x} after the failure: {fetched}"


@cocotb.test()
async def test_refused_requests(dut):
    env = await start(dut)
    line = 0x55
    bad = []

    def add(op, sectors, beats, kind, **fields):
        warp, tag = env.free_key()
        warp = fields.pop("warp", warp)
        bad.append(Request(warp, tag, op, line, sectors, beats=beats, kind=kind, **fields))

    full = (1 << 64) - 1
    add(5, 0b0001, None, "malformed")
    add(OP_LOAD, 0b0000, None, "malformed")
    add(OP_LOAD, 0b0001, None, "malformed", scope=3)
    add(OP_LOAD, 0b0001, None, "malformed", warp=50)
    add(OP_LOAD, 0b0001, None, "malformed", sem=SEM_RELEASE)
    add(OP_STORE, 0b0001, [(0, 1, full, 0)], "malformed")
    add(OP_STORE, 0b0101, [(0, 0, 0xF, 0), (1, 1, 0xF << 32, 0)], "malformed")
    add(OP_STORE, 0b0001, [(0, 1, 0xF, 0)], "malformed", sem=SEM_ACQUIRE)
    add(OP_STORE, 0b1000, [(0, 1, 0, 0)], "malformed")
    add(OP_ATOMIC, 0b0001, [(0, 1, 0xFF, 0)], "malformed")
    add(OP_ATOMIC, 0b0001, [(0, 1, 0xF << 2, 0)], "malformed")
    add(OP_ATOMIC, 0b0011, [(0, 1, 0xF, 0)], "malformed")
    add(OP_ATOMIC, 0b0001, [(0, 1, 0xFF, 0)], "malformed", aop=10, asize=1)
    add(OP_ATOMIC, 0b0001, [(0, 1, 0xF, 0)], "malformed", aop=13)
    add(OP_FENCE, 0b0000, None, "malformed")
    # Fences and non-relaxed accesses are served by the scope engine
    add(OP_FENCE, 0b0000, None, "ok", sem=SEM_ACQ_REL, scope=SCOPE_DEVICE)
    add(OP_LOAD, 0b0001, None, "ok", sem=SEM_ACQUIRE, scope=SCOPE_DEVICE)
    add(OP_STORE, 0b0101, [(0, 0, 0xF, 0), (1, 1, 0xF, 0)], "ok", sem=SEM_RELEASE)
    add(OP_ATOMIC, 0b0010, [(0, 1, 0xF << 40, 0)], "ok", sem=SEM_ACQ_REL)
    for req in bad:
        env.send(req)
    env.load(line, 0b1111)
    await env.run()
    assert len(env.fills) == 1, "a malformed request reached the crossbar"


@cocotb.test()
async def test_acquire_clears_l1(dut):
    env = await start(dut, latency=(40, 40))
    line = 0x99
    env.load(line, 0b1111)
    await env.run()
    env.fence(SEM_ACQUIRE, SCOPE_DEVICE)
    await env.run()
    env.load(line, 0b0001)
    await env.run(cycles=10, until_idle=False)
    assert len(fills_for(env, line)) == 2, "acquire fence left the line valid"
    env.fence(SEM_ACQUIRE, SCOPE_DEVICE)
    await env.run()
    env.load(line, 0b0001)
    await env.run()
    fills = fills_for(env, line)
    assert len(fills) == 3, f"a fill in flight across the acquire was installed: {fills}"
    env.load(line, 0b0001)
    await env.run()
    assert len(fills_for(env, line)) == 3, "the fresh fill was not installed"


@cocotb.test()
async def test_full_mshr_file(dut):
    env = await start(dut, latency=(150, 150))
    count = L1_MSHRS + 8
    for index in range(count):
        env.load(0x1000 + index, 0b0001)
    await env.run()
    assert len(env.fills) == count
    assert env.stall_cycles > 0


@cocotb.test()
async def test_hit_throughput(dut):
    env = await start(dut, gap_prob=0.0)
    lines = [0x500 + index for index in range(16)]
    for line in lines:
        env.load(line, 0b1111)
    await env.run()
    for sectors, floor in ((0b0001, 0.9), (0b1111, 0.9)):
        for index in range(400):
            env.load(lines[index % len(lines)], sectors)
        first, beats = env.cycle, env.responses
        await env.run()
        rate = (env.responses - beats) / (env.cycle - first)
        dut._log.info("hits with sectors %#x: %.2f response beats a cycle", sectors, rate)
        assert rate >= floor, f"hit rate {rate:.2f} below {floor}"
    assert len(env.fills) == len(lines)


def flag_line(warp):
    """Line written only by one warp's releases, so their late issue changes no expectation."""
    return 0x7_0000 + 0x41 * warp


def random_traffic(env, count, lines, poison_rate=0.0):
    for line in lines:
        if env.rng.random() < poison_rate:
            env.poison.add(line)
    scopes = [SCOPE_WG, SCOPE_DEVICE, SCOPE_SYSTEM]
    for _ in range(count):
        line = env.rng.choice(lines)
        roll = env.rng.random()
        sectors = env.rng.randrange(1, 16)
        if roll < 0.52:
            env.load(line, sectors)
        elif roll < 0.60:
            env.load(line, sectors, scope=env.rng.choice([SCOPE_DEVICE, SCOPE_SYSTEM]))
        elif roll < 0.80:
            env.store(line, sectors, fill_be=env.rng.getrandbits(64))
        elif roll < 0.88:
            asize = env.rng.randrange(2)
            sem = env.rng.choice([SEM_RELAXED, SEM_RELAXED, SEM_ACQUIRE])
            env.atomic(line, env.rng.randrange(4), env.rng.randrange(4 if asize else 8),
                       aop=env.rng.choice([AOP_ADD, AOP_XCHG]), asize=asize, sem=sem,
                       scope=env.rng.choice(scopes))
        elif roll < 0.92:
            env.fence(env.rng.choice([SEM_ACQUIRE, SEM_RELEASE, SEM_ACQ_REL]),
                      scope=env.rng.choice(scopes))
        elif roll < 0.95:
            env.load(line, sectors, scope=env.rng.choice(scopes), sem=SEM_ACQUIRE)
        else:
            warp, tag = env.free_key()
            flag = flag_line(warp)
            if env.rng.random() < 0.7:
                env.store(flag, sectors, sem=SEM_RELEASE, key=(warp, tag),
                          scope=env.rng.choice(scopes))
            else:
                asize = env.rng.randrange(2)
                env.atomic(flag, env.rng.randrange(4), env.rng.randrange(4 if asize else 8),
                           aop=AOP_ADD, asize=asize, key=(warp, tag),
                           sem=env.rng.choice([SEM_RELEASE, SEM_ACQ_REL]),
                           scope=env.rng.choice(scopes))


def random_lines(rng):
    # Twelve lines in each of two sets force evictions, the rest spread out
    lines = [(tag << 6) | s for s in (3, 17) for tag in rng.sample(range(1, 4096), 12)]
    return lines + [rng.getrandbits(33) for _ in range(16)]


@cocotb.test()
async def test_random(dut):
    seed = int(os.environ.get("L1_SEED", "7"))
    count = int(os.environ.get("L1_COUNT", "3000"))
    env = await start(dut, seed=seed, latency=(3, 80), take_prob=0.7, gap_prob=0.05,
                      sys_delay=6)
    lines = random_lines(env.rng)
    # Every queued request holds a warp and tag of its own, so a build with
    # few warps takes the traffic in batches
    batch = N_WARP * 128
    for first in range(0, count, batch):
        random_traffic(env, min(batch, count - first), lines, poison_rate=0.05 if first == 0 else 0.0)
        await env.run()
    dut._log.info("random: %d responses, %d fills, %d holding cycles, %d stall cycles, "
                  "%d L1 clears, longest release wait %d",
                  env.responses, len(env.fills), env.hold_cycles, env.stall_cycles,
                  len(env.flash_cycles), env.release_wait_max)
    assert env.flash_cycles, "no acquire cleared the L1"
    assert env.release_wait_max > 0, "no release wait was reported"


@cocotb.test()
async def test_random_fetch_errors(dut):
    seed = int(os.environ.get("L1_SEED", "7"))
    env = await start(dut, seed=seed, latency=(3, 80), take_prob=0.7, gap_prob=0.05,
                      sys_delay=6)
    env.fail_rate = 0.15
    # Eight lines of one set, so chains of MSHRs form and ways are evicted
    lines = random_lines(env.rng)[:8]
    batch = N_WARP * 64
    for first in range(0, 6000, batch):
        random_traffic(env, min(batch, 6000 - first), lines)
        await env.run()
    dut._log.info("random fetch errors: %d responses, %d fills, %d of them failed",
                  env.responses, len(env.fills), env.failed_fetches)
    assert env.failed_fetches > 0, "no fetch failed"


@cocotb.test()
async def test_reset_in_traffic(dut):
    env = await start(dut, seed=3, latency=(10, 60))
    lines = random_lines(env.rng)
    random_traffic(env, 400, lines)
    await env.run(cycles=300, until_idle=False)
    dut.i_rst_n.value = 0
    await RisingEdge(dut.i_clk)
    await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    dut.i_cu_req_valid.value = 0
    dut.i_xrsp_valid.value = 0
    dut.i_xreq_grant.value = 0
    dut.i_sys_acq_done.value = 0
    # Both sides abandon what was open, so start from an empty model
    env = Env(dut, seed=4, latency=(10, 60))
    env.mem, env.shadow = Memory(), Memory()
    random_traffic(env, 400, lines)
    await env.run()


def test_l1_runner():
    """Build and run with Verilator (called by pytest or directly)."""
    from cocotb_tools.check_results import get_results
    from cocotb_tools.runner import get_runner

    root = Path(__file__).resolve().parents[3]
    sources = [root / "rtl" / "rl_pkg.sv", *sorted((root / "rtl" / "common").glob("*.sv")),
               *sorted((root / "rtl" / "l1").glob("*.sv")), Path(__file__).with_name("tb_l1.sv")]
    build = Path(os.environ.get("SIM_BUILD", "sim_build")).resolve()
    runner = get_runner("verilator")
    runner.build(sources=sources, hdl_toplevel="tb_l1", build_dir=build,
                 always=os.environ.get("L1_REBUILD", "1") == "1",
                 build_args=["--assert", "-Wno-fatal", "-Wno-UNUSEDPARAM", "--x-assign", "unique",
                             "--x-initial", "unique", "-j", "4"],
                 timescale=("1ns", "1ps"))
    results = runner.test(hdl_toplevel="tb_l1", test_module=["test_l1", "test_scope"],
                build_dir=build,
                test_dir=build, plusargs=["+verilator+rand+reset+2"],
                extra_env={"PYTHONPATH": str(Path(__file__).parent)},
                testcase=os.environ.get("L1_TESTCASE") or None)
    total, failed = get_results(results)
    assert total > 0 and failed == 0, f"{failed} of {total} tests failed"


if __name__ == "__main__":
    test_l1_runner()
