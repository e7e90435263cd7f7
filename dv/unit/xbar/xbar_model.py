"""Reference model and traffic agents of the crossbar unit testbench."""

import random
from collections import deque
from dataclasses import dataclass, field

N_CU = 4
N_BANK = 4
N_WARP = 48
XREQ_DEPTH = 4
XRSP_DEPTH = 6
XBAR_AGE_LIMIT = 16
LADDR_W = 33

# Packed layouts, most significant field first
XREQ_FIELDS = (
    ("warp", 6),
    ("tag", 8),
    ("fill", 1),
    ("mshr", 5),
    ("epoch", 1),
    ("op", 3),
    ("aop", 4),
    ("asize", 1),
    ("scope", 2),
    ("sem", 2),
    ("laddr", LADDR_W),
    ("sectors", 4),
    ("src", 2),
    ("half", 1),
    ("last", 1),
    ("be", 64),
    ("data", 512),
)

XRSP_FIELDS = (
    ("warp", 6),
    ("tag", 8),
    ("fill", 1),
    ("mshr", 5),
    ("epoch", 1),
    ("op", 3),
    ("dst", 2),
    ("half", 1),
    ("err", 1),
    ("last", 1),
    ("data", 512),
)

XREQ_W = sum(width for _, width in XREQ_FIELDS)
XRSP_W = sum(width for _, width in XRSP_FIELDS)

OP_LOAD, OP_STORE, OP_ATOMIC = 0, 1, 2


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


def split(word, count, width):
    mask = (1 << width) - 1
    return [(word >> (width * idx)) & mask for idx in range(count)]


def join(items, width):
    word = 0
    for idx, item in enumerate(items):
        word |= item << (width * idx)
    return word


def bank_of(laddr):
    fold = 0
    for pair in range(LADDR_W // 2):
        fold ^= (laddr >> (2 * pair)) & 3
    return fold ^ ((laddr >> (LADDR_W - 1)) & 1)


def beats_of(sectors):
    return int(bool(sectors & 0x3)) + int(bool(sectors & 0xC))


@dataclass
class Phase:
    """Traffic and readiness settings for a stretch of cycles."""

    cycles: int
    issue: float = 0.5
    bank_ready: float = 1.0
    room: float = 1.0
    rsp_ready: float = 1.0
    bank_send: float = 1.0
    hot_bank: int = -1
    hot_share: float = 0.0
    gap: float = 0.1
    stuck_room: tuple = ()


@dataclass
class ReqBeat:
    bank: int
    word: int
    first: bool
    last: bool
    gap: int = 0


@dataclass
class Tile:
    plan: deque = field(default_factory=deque)


class XbarModel:
    """Expected contents of every crossbar queue, as seen from the ports.

    Requests are kept per source and bank in acceptance order, responses per
    bank and destination in send order. Rules checked against the ports:
    order per queue, whole-request delivery to a bank, room at pick time, the
    grant pulse one cycle after a taken last beat, one credit per response
    beat in its first cycle on o_rsp, and queue capacities.
    """

    def __init__(self, rng, log):
        self.rng = rng
        self.log = log
        self.seq = 0
        self.errors = []
        self.takes = []
        self.stats = {"req": 0, "req_beats": 0, "rsp_beats": 0, "bank_busy": 0, "cycles": 0}
        self.reset()

    # Whole state, also after a mid-traffic reset
    def reset(self):
        self.tiles = [Tile() for _ in range(N_CU)]
        self.req_q = {(src, bank): deque() for src in range(N_CU) for bank in range(N_BANK)}
        self.bank_open = [None] * N_BANK
        self.grant_expect = 0
        self.room_prev = (1 << (N_CU * N_BANK)) - 1
        self.prev_bank = [(False, 0, False)] * N_BANK
        self.prev_rsp = [(False, 0, False)] * N_CU
        self.rsp_pending = [[deque() for _ in range(N_CU)] for _ in range(N_BANK)]
        self.rsp_q = {(bank, dst): deque() for bank in range(N_BANK) for dst in range(N_CU)}
        self.credits = [[XRSP_DEPTH] * N_CU for _ in range(N_BANK)]
        self.others_served = [[0] * N_BANK for _ in range(N_CU)]
        self.quiet_cycles = 1

    def fail(self, cycle, text):
        message = f"cycle {cycle}: {text}"
        self.errors.append(message)
        self.log.error(message)

    def next_seq(self):
        self.seq += 1
        return self.seq

    # Request generation
    def new_request(self, src, phase):
        rng = self.rng
        if phase.hot_bank >= 0 and rng.random() < phase.hot_share:
            bank = phase.hot_bank
        else:
            bank = rng.randrange(N_BANK)
        laddr = rng.getrandbits(LADDR_W)
        laddr ^= bank_of(laddr) ^ bank
        kind = rng.random()
        fill = 0
        if kind < 0.35:
            op = OP_LOAD
        elif kind < 0.55:
            op = OP_LOAD
            fill = 1
        elif kind < 0.9:
            op = OP_STORE
        else:
            op = OP_ATOMIC
        if op == OP_ATOMIC:
            sectors = 1 << rng.randrange(4)
        else:
            sectors = rng.randrange(1, 16)
        header = {
            "warp": rng.randrange(N_WARP),
            "tag": rng.getrandbits(8),
            "fill": fill,
            "mshr": rng.getrandbits(5),
            "epoch": rng.getrandbits(1),
            "op": op,
            "aop": rng.randrange(12),
            "asize": rng.getrandbits(1),
            "scope": rng.randrange(3),
            "sem": rng.randrange(4),
            "laddr": laddr,
            "sectors": sectors,
        }
        if op == OP_STORE:
            halves = [half for half in (0, 1) if sectors & (0x3 << (2 * half))]
        else:
            halves = [rng.getrandbits(1)]
        for idx, half in enumerate(halves):
            beat = dict(header)
            beat["src"] = rng.getrandbits(2)
            beat["half"] = half
            beat["last"] = int(idx == len(halves) - 1)
            beat["be"] = rng.getrandbits(64)
            beat["data"] = (rng.getrandbits(448) << 64) | (self.next_seq() << 4) | src
            gap = 0
            if idx > 0 and rng.random() < phase.gap:
                gap = rng.randrange(1, 2 * XBAR_AGE_LIMIT)
            self.tiles[src].plan.append(
                ReqBeat(bank, pack(XREQ_FIELDS, beat), idx == 0, bool(beat["last"]), gap)
            )

    def respond(self, bank, request):
        """Queue the response beats of a request a bank has taken."""
        hdr = unpack(XREQ_FIELDS, request)
        dst = hdr["src"]
        count = beats_of(hdr["sectors"]) if hdr["op"] == OP_LOAD else 1
        for idx in range(count):
            beat = {name: hdr[name] for name in ("warp", "tag", "fill", "mshr", "epoch", "op")}
            beat["dst"] = dst
            beat["half"] = idx
            beat["err"] = int(self.rng.random() < 0.05)
            beat["last"] = int(idx == count - 1)
            beat["data"] = (
                (self.rng.getrandbits(470) << 40) | (self.next_seq() << 4) | (dst << 2) | bank
            )
            self.rsp_pending[bank][dst].append(pack(XRSP_FIELDS, beat))

    def idle(self):
        busy = any(tile.plan for tile in self.tiles)
        busy |= any(queue for queue in self.req_q.values())
        busy |= any(queue for queue in self.rsp_q.values())
        busy |= any(any(per_dst) for per_dst in self.rsp_pending)
        busy |= self.grant_expect != 0
        busy |= any(valid for valid, _, _ in self.prev_rsp)
        busy |= any(valid and not taken for valid, _, taken in self.prev_bank)
        return not busy

    def step(self, cycle, phase, out, force_ready=None):
        """One cycle: check the outputs and return the inputs to drive."""
        rng = self.rng
        self.stats["cycles"] += 1
        inputs = {}

        # Grant pulses, one cycle after a taken last beat
        if out["grant"] != self.grant_expect:
            self.fail(cycle, f"grant {out['grant']:#06x}, expected {self.grant_expect:#06x}")
        self.grant_expect = 0

        # Request queue capacity
        for src in range(N_CU):
            for bank in range(N_BANK):
                held = len(self.req_q[(src, bank)])
                ready = (out["req_ready"] >> (src * N_BANK + bank)) & 1
                if self.quiet_cycles == 0 and held < XREQ_DEPTH and not ready:
                    self.fail(cycle, f"ready low for source {src} bank {bank} holding {held}")
                if held > XREQ_DEPTH and ready:
                    self.fail(cycle, f"ready high for source {src} bank {bank} holding {held}")
        self.quiet_cycles = max(0, self.quiet_cycles - 1)

        # Response ports and credits
        credit_expect = 0
        rsp_ready = 0
        for dst in range(N_CU):
            valid, word = out["rsp_valid"][dst], out["rsp"][dst]
            prev_valid, prev_word, prev_taken = self.prev_rsp[dst]
            fresh = valid and (not prev_valid or prev_taken)
            if prev_valid and not prev_taken and not (valid and word == prev_word):
                self.fail(cycle, f"response to tile {dst} changed while stalled")
            if not valid:
                for bank in range(N_BANK):
                    queue = self.rsp_q[(bank, dst)]
                    if queue and queue[0][1] <= cycle - 2:
                        self.fail(cycle, f"tile port {dst} idle with a beat of bank {bank} queued")
            bank = word & 3
            if fresh:
                credit_expect |= 1 << (bank * N_CU + dst)
            ready = rng.random() < phase.rsp_ready
            rsp_ready |= int(ready) << dst
            taken = valid and ready
            if taken:
                queue = self.rsp_q[(bank, dst)]
                if not queue:
                    self.fail(cycle, f"unexpected response at tile {dst}: {word:#x}")
                elif queue[0][0] != word:
                    self.fail(cycle, f"response order at tile {dst} from bank {bank}")
                else:
                    queue.popleft()
                self.stats["rsp_beats"] += 1
            self.prev_rsp[dst] = (valid, word, taken)
        if out["credit"] != credit_expect:
            self.fail(cycle, f"credit {out['credit']:#06x}, expected {credit_expect:#06x}")
        for bank in range(N_BANK):
            for dst in range(N_CU):
                self.credits[bank][dst] += (out["credit"] >> (bank * N_CU + dst)) & 1
                if self.credits[bank][dst] > XRSP_DEPTH:
                    self.fail(cycle, f"credits of bank {bank} tile {dst} above {XRSP_DEPTH}")

        # Bank request ports
        bank_ready = 0
        for bank in range(N_BANK):
            valid, word = out["bank_valid"][bank], out["bank_req"][bank]
            prev_valid, prev_word, prev_taken = self.prev_bank[bank]
            fresh = valid and (not prev_valid or prev_taken)
            if prev_valid and not prev_taken and not (valid and word == prev_word):
                self.fail(cycle, f"request to bank {bank} changed while stalled")
            if not valid:
                self.check_bank_idle(cycle, bank)
            src = (word >> (2 + 64 + 512)) & 3
            if fresh and self.bank_open[bank] is None:
                if not (self.room_prev >> (bank * N_CU + src)) & 1:
                    self.fail(cycle, f"bank {bank} got source {src} picked without room")
            if force_ready is not None:
                ready = bool((force_ready >> bank) & 1)
            else:
                ready = rng.random() < phase.bank_ready
            bank_ready |= int(ready) << bank
            taken = valid and ready
            if valid:
                self.stats["bank_busy"] += 1
            if taken:
                self.take(cycle, bank, src, word)
            self.prev_bank[bank] = (valid, word, taken)

        # Tiles
        req_valid = 0
        req_bank = 0
        req_words = [0] * N_CU
        for src in range(N_CU):
            tile = self.tiles[src]
            if not tile.plan and rng.random() < phase.issue:
                self.new_request(src, phase)
            if not tile.plan:
                req_words[src] = rng.getrandbits(XREQ_W)
                continue
            beat = tile.plan[0]
            if beat.gap > 0:
                beat.gap -= 1
                req_words[src] = rng.getrandbits(XREQ_W)
                continue
            req_valid |= 1 << src
            req_bank |= beat.bank << (2 * src)
            req_words[src] = beat.word
            if (out["req_ready"] >> (src * N_BANK + beat.bank)) & 1:
                expect = (beat.word & ~(3 << (2 + 64 + 512))) | (src << (2 + 64 + 512))
                self.req_q[(src, beat.bank)].append((expect, beat.first, beat.last, cycle))
                tile.plan.popleft()
                self.stats["req_beats"] += 1
                self.stats["req"] += int(beat.first)

        # Bank responses against credits
        rsp_valid = 0
        rsp_words = [0] * N_BANK
        for bank in range(N_BANK):
            ready_dst = [
                dst
                for dst in range(N_CU)
                if self.rsp_pending[bank][dst] and self.credits[bank][dst] > 0
            ]
            if ready_dst and rng.random() < phase.bank_send:
                dst = rng.choice(ready_dst)
                word = self.rsp_pending[bank][dst].popleft()
                self.credits[bank][dst] -= 1
                self.rsp_q[(bank, dst)].append((word, cycle))
                rsp_valid |= 1 << bank
                rsp_words[bank] = word
            else:
                rsp_words[bank] = rng.getrandbits(XRSP_W)

        # Response room per bank and source
        room = 0
        for bank in range(N_BANK):
            for src in range(N_CU):
                high = rng.random() < phase.room and (bank, src) not in phase.stuck_room
                room |= int(high) << (bank * N_CU + src)
                if not high:
                    self.others_served[src][bank] = 0
        self.room_prev = room

        inputs["req_valid"] = req_valid
        inputs["req_bank"] = req_bank
        inputs["req"] = join(req_words, XREQ_W)
        inputs["rsp_ready"] = rsp_ready
        inputs["bank_ready"] = bank_ready
        inputs["room"] = room
        inputs["bank_rsp_valid"] = rsp_valid
        inputs["bank_rsp"] = join(rsp_words, XRSP_W)
        return inputs

    def check_bank_idle(self, cycle, bank):
        """An idle bank input had nothing it could pick in the cycle before."""
        for src in range(N_CU):
            queue = self.req_q[(src, bank)]
            if not queue or queue[0][3] > cycle - 2:
                continue
            if self.bank_open[bank] is None:
                could = (self.room_prev >> (bank * N_CU + src)) & 1
            else:
                could = self.bank_open[bank] == src
            if could:
                self.fail(cycle, f"bank {bank} idle while source {src} waits")

    def take(self, cycle, bank, src, word):
        """A bank takes one request beat."""
        if self.bank_open[bank] is not None and self.bank_open[bank] != src:
            self.fail(cycle, f"bank {bank} got source {src} inside a request of {self.bank_open[bank]}")
        queue = self.req_q[(src, bank)]
        if not queue:
            self.fail(cycle, f"bank {bank} got a beat nobody sent: {word:#x}")
            return
        expect, first, last, _ = queue[0]
        if expect != word:
            self.fail(cycle, f"bank {bank} got source {src} out of order or corrupted")
            return
        queue.popleft()
        self.takes.append((cycle, bank, src, first))

        # A head that keeps waiting with room is passed by a bounded number of requests
        if first:
            limit = 2 * (N_CU - 1) + 1
            for other in range(N_CU):
                if other == src:
                    continue
                waiting = self.req_q[(other, bank)]
                if waiting and waiting[0][1]:
                    self.others_served[other][bank] += 1
                    if self.others_served[other][bank] > limit:
                        self.fail(cycle, f"source {other} passed over {limit} times at bank {bank}")
                else:
                    self.others_served[other][bank] = 0
            self.others_served[src][bank] = 0

        self.bank_open[bank] = None if last else src
        if last:
            self.grant_expect |= 1 << (src * N_BANK + bank)
            self.respond(bank, word)
