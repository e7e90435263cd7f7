"""Unit tests of the system-scope unit: generation advances and value reuse,
host port arbitration and routing, window hold and idle, error merge, reset."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge

N_CU = 4
N_BANK = 4
N_GEN = 16
GEN_MASK = N_GEN - 1
LADDR_W = 33
PERIOD_PS = 3125
PERIOD_HIGH_PS = 1563

# Packed fields, most significant first
AX_FIELDS = (7, 40, 8, 3, 2)        # id, addr, len, size, burst
W_FIELDS = (256, 32, 1)             # data, strb, last
R_FIELDS = (7, 256, 2, 1)           # id, data, resp, last
B_FIELDS = (7, 2)                   # id, resp
ERR_FIELDS = (3, 40)                # cause, addr
AX_W = sum(AX_FIELDS)
W_W = sum(W_FIELDS)
ERR_W = sum(ERR_FIELDS)
BANK_ID_LSB = 5
ERR_HOST_WRITE = 5
SIZE_32B = 5
BURST_INCR = 1
RESP_OKAY = 0
RESP_SLVERR = 2

# Rules the banks and tiles rely on (interface contract of the unit)
BANK_GEN_STAGES = 3         # a done comes at least this long after G moved
HOLD_REACH = 6              # idle never within this many cycles of the hold rising
ADVANCE_QUIET = 32          # an advance pending longer than this must show as waiting
ADVANCE_ANSWER = 16         # a done comes at most this long after its move
HANG_LIMIT = 6000

# A bank keeps at most this many reads and write-throughs open
READS_OPEN = 32
WRITES_OPEN = 8


def val(signal):
    value = signal.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def mask(width):
    return (1 << width) - 1


def pack(fields, values):
    word = 0
    for width, value in zip(fields, values):
        word = (word << width) | (value & mask(width))
    return word


def unpack(fields, word):
    values = []
    for width in reversed(fields):
        values.append(word & mask(width))
        word >>= width
    return list(reversed(values))


def bits(word, count):
    return [(word >> index) & 1 for index in range(count)]


def join(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & mask(width)) << (index * width)
    return word


def beat_data(tag, beat):
    """Deterministic 256-bit pattern of one beat."""
    rng = random.Random(tag * 8 + beat)
    return rng.getrandbits(256)


class Failures:
    def __init__(self, log):
        self.log = log
        self.items = []

    def add(self, cycle, text):
        message = f"cycle {cycle}: {text}"
        if len(self.items) < 20:
            self.log.error(message)
        self.items.append(message)


class Stable:
    """AXI rule on one channel: once valid, held with a stable payload until ready."""

    def __init__(self, name, fail):
        self.name = name
        self.fail = fail
        self.waiting = None

    def reset(self):
        self.waiting = None

    def check(self, cycle, valid, ready, payload):
        if self.waiting is not None:
            if not valid:
                self.fail.add(cycle, f"{self.name} valid dropped before ready")
            elif payload != self.waiting:
                self.fail.add(cycle, f"{self.name} payload changed before ready")
        self.waiting = payload if valid and not ready else None


# ---------------------------------------------------------------------------
# Tiles, banks' generation side, and the reuse rule


class Tiles:
    """rl_scope's side: a level request held until a one-cycle done, then low
    for at least one cycle."""

    def __init__(self, h):
        self.h = h
        self.rate = 0.0
        self.reset()

    def reset(self):
        self.forced = set()
        self.req = [0] * N_CU
        self.rise = [None] * N_CU
        self.next_time = [0] * N_CU
        self.done_count = 0
        self.done_cycles = []
        self.dones = [0] * N_CU

    def drive(self, cycle):
        rng = self.h.rng
        for cu in range(N_CU):
            if self.req[cu] or cycle < self.next_time[cu]:
                continue
            if cu in self.forced or (self.rate and rng.random() < self.rate):
                self.req[cu] = 1
                self.rise[cu] = cycle
                self.forced.discard(cu)
        self.h.dut.sys_acq_req.value = join(self.req, 1)

    def request(self, *cus):
        self.forced.update(cus)

    def pending(self):
        return [cu for cu in range(N_CU) if self.req[cu]]

    def on_done(self, cycle, cu):
        self.req[cu] = 0
        self.rise[cu] = None
        self.next_time[cu] = cycle + 2 + self.h.rng.choice((0, 0, 1, 5, 20))
        self.done_count += 1
        self.dones[cu] += 1
        self.done_cycles.append((cu, cycle))


class SweepBanks:
    """Banks' scrubber handshake and their held bits. A bank decides with the
    generation it saw GEN_LAG cycles ago and reports a new holder one cycle
    after allocating it."""

    GEN_LAG = 2

    def __init__(self, h):
        self.h = h
        self.sweep_min = 64
        self.sweep_max = 200
        self.alloc_rate = 0.0
        self.life = (5, 150)
        self.reset()

    def reset(self):
        self.active = [False] * N_BANK
        self.done_at = [None] * N_BANK
        self.done_now = [0] * N_BANK
        self.holders = [[] for _ in range(N_BANK)]
        self.gen_seen = [0] * (self.GEN_LAG + 1)
        self.active_driven = [0, 0]

    def hold(self, bank, gen, until):
        self.holders[bank].append((gen, until))

    def held_vector(self, cycle):
        word = 0
        for bank in range(N_BANK):
            for gen, until in self.holders[bank]:
                if until > cycle:
                    word |= 1 << (bank * N_GEN + gen)
        return word

    def drive(self, cycle):
        rng = self.h.rng
        for bank in range(N_BANK):
            self.holders[bank] = [(gen, until) for gen, until in self.holders[bank] if until > cycle]
            if self.alloc_rate and rng.random() < self.alloc_rate:
                self.holders[bank].append((self.gen_seen[-1], cycle + 1 + rng.randint(*self.life)))
            self.done_now[bank] = 0
            if self.active[bank] and cycle >= self.done_at[bank]:
                self.active[bank] = False
                self.done_now[bank] = 1
        dut = self.h.dut
        dut.sweep_done.value = join(self.done_now, 1)
        active_word = join([int(active) for active in self.active], 1)
        dut.bank_sweep_active.value = active_word
        self.active_driven = [self.active_driven[1], active_word]
        # A holder allocated this cycle shows from the next one
        dut.gen_held.value = self.held_vector(cycle - 1)
        self.h.reuse.note_held(cycle, self.held_vector(cycle - 1))
        self.h.reuse.note_sweep_done(cycle, self.done_now)

    def sample(self, cycle, gen, start):
        self.gen_seen = [gen] + self.gen_seen[:-1]
        if start:
            for bank in range(N_BANK):
                if self.active[bank]:
                    self.h.fail.add(cycle, f"sweep start while bank {bank} still sweeps")
                self.active[bank] = True
                self.done_at[bank] = cycle + self.h.rng.randint(self.sweep_min, self.sweep_max)


class Reuse:
    """Independent bookkeeping of rule 4: a value may become current again only
    after a sweep of all banks that started after it retired and after its
    held bit was last high, and that has ended."""

    def __init__(self, h):
        self.h = h
        self.reset()

    def reset(self):
        self.retired = {}
        self.last_held = [None] * N_GEN
        self.sweeps = []
        self.moves = []

    def note_held(self, cycle, vector):
        for bank in range(N_BANK):
            for gen in range(N_GEN):
                if (vector >> (bank * N_GEN + gen)) & 1:
                    self.last_held[gen] = cycle

    def note_sweep_start(self, cycle):
        self.sweeps.append({"start": cycle, "done": set(), "end": None})

    def note_sweep_done(self, cycle, done):
        for bank in range(N_BANK):
            if done[bank]:
                open_sweeps = [sweep for sweep in self.sweeps if sweep["end"] is None]
                if not open_sweeps:
                    self.h.fail.add(cycle, f"bank {bank} sweep done with no sweep started")
                    continue
                sweep = open_sweeps[0]
                sweep["done"].add(bank)
                if len(sweep["done"]) == N_BANK:
                    sweep["end"] = cycle

    def free(self, gen, cycle):
        if gen not in self.retired:
            return gen != 0 or not self.moves
        after = max(self.retired[gen], self.last_held[gen] if self.last_held[gen] is not None else -1)
        return any(sweep["start"] > after and sweep["end"] is not None and sweep["end"] < cycle
                   for sweep in self.sweeps)

    def note_move(self, cycle, old, new):
        if new != (old + 1) & GEN_MASK:
            self.h.fail.add(cycle, f"generation moved from {old} to {new}")
        if not self.free(new, cycle):
            self.h.fail.add(cycle, f"generation {new} reused before a sweep that began after it retired "
                                   f"and after its last holder")
        self.retired[old] = cycle
        self.retired.pop(new, None)
        self.moves.append((cycle, new))


class GenMonitor:
    """Checks of the advance handshake against the tiles' requests."""

    def __init__(self, h):
        self.h = h
        self.reset()

    def reset(self):
        self.gen = 0
        self.pending_at_move = None
        self.last_move = None
        self.wait_cycles = 0
        self.urgent_cycles = 0
        self.sweep_starts = 0
        self.reported = set()
        self.max_wait = 0

    def sample(self, cycle):
        h = self.h
        dut = h.dut
        tiles = h.tiles
        gen = val(dut.gen)
        if val(dut.generation) != gen:
            h.fail.add(cycle, "GENERATION status differs from the banks' generation")
        done = bits(val(dut.sys_acq_done), N_CU)
        start = val(dut.sweep_start)
        wait = val(dut.advance_wait)
        urgent = val(dut.scrub_urgent)

        if gen != self.gen:
            if self.pending_at_move:
                h.fail.add(cycle, f"generation moved again before tiles {sorted(self.pending_at_move)} were done")
            h.reuse.note_move(cycle, self.gen, gen)
            # Requests visible to the unit in the cycle before the move
            self.pending_at_move = {cu for cu in tiles.pending() if tiles.rise[cu] < cycle}
            self.last_move = cycle
            self.gen = gen

        for cu in range(N_CU):
            if not done[cu]:
                continue
            if not tiles.req[cu]:
                h.fail.add(cycle, f"done to tile {cu} without a request")
                continue
            if self.last_move is None or tiles.rise[cu] >= self.last_move:
                h.fail.add(cycle, f"tile {cu} done without a generation move after its request")
            elif cycle - self.last_move < BANK_GEN_STAGES:
                h.fail.add(cycle, f"tile {cu} done {cycle - self.last_move} cycles after the move")
            if self.pending_at_move is not None:
                self.pending_at_move.discard(cu)
            self.reported.discard(cu)
            tiles.on_done(cycle, cu)

        if start:
            h.reuse.note_sweep_start(cycle)
            self.sweep_starts += 1
        h.banks.sample(cycle, gen, start)

        if wait != urgent:
            h.fail.add(cycle, "scrub urgent differs from advance wait")
        if wait and not tiles.pending():
            h.fail.add(cycle, "advance waits with no request")
        self.wait_cycles += wait
        self.urgent_cycles += urgent
        for cu in tiles.pending():
            age = cycle - tiles.rise[cu]
            self.max_wait = max(self.max_wait, age)
            in_batch = self.last_move is not None and self.last_move > tiles.rise[cu]
            if cu in self.reported:
                continue
            if in_batch and cycle - self.last_move > ADVANCE_ANSWER:
                h.fail.add(cycle, f"tile {cu} not answered {cycle - self.last_move} cycles after its move")
                self.reported.add(cu)
            elif not in_batch and age > ADVANCE_QUIET and not wait:
                h.fail.add(cycle, f"tile {cu} waits {age} cycles without the advance-wait flag")
                self.reported.add(cu)
            elif age > HANG_LIMIT:
                h.fail.add(cycle, f"tile {cu} advance hangs")
                self.reported.add(cu)

        if val(dut.sweep_active) != h.banks.active_driven[0]:
            h.fail.add(cycle, "SCRUB_STATUS sweep bits do not follow the banks one cycle later")


# ---------------------------------------------------------------------------
# Host port


class BankHost:
    """One bank's side of the host channels: issues reads and write-throughs,
    takes R and B with random ready gaps and checks what comes back."""

    def __init__(self, h, bank):
        self.h = h
        self.bank = bank
        self.ar_rate = 0.5
        self.aw_rate = 0.5
        self.w_rate = 0.7
        self.r_ready_rate = 0.8
        self.b_ready_rate = 0.8
        self.reset()

    def reset(self):
        self.ar_queue = []
        self.ar_cur = None
        self.aw_queue = []
        self.aw_cur = None
        self.w_queue = []
        self.w_beat = 0
        self.w_cur = None
        self.r_expect = {}
        self.b_expect = []
        self.r_ready = 0
        self.b_ready = 0
        self.seq = 0
        self.reads_done = 0
        self.writes_done = 0
        self.grants = 0
        self.waited = 0

    def add_read(self):
        rng = self.h.rng
        ident = (self.bank << BANK_ID_LSB) | rng.getrandbits(5)
        addr = rng.getrandbits(33) << 7
        length = rng.randint(0, 3)
        self.ar_queue.append((ident, addr, length))

    def add_write(self):
        rng = self.h.rng
        seq = self.seq
        self.seq += 1
        addr = (rng.getrandbits(33) << 7)
        tag = (self.bank << 20) | seq
        beats = [(beat_data(tag, beat), rng.getrandbits(32), int(beat == 3)) for beat in range(4)]
        self.aw_queue.append((self.bank << BANK_ID_LSB, addr, 3, tag, beats))
        self.w_queue.append(beats)

    def reads_open(self):
        return len(self.ar_queue) + int(self.ar_cur is not None) + sum(map(len, self.r_expect.values()))

    def writes_open(self):
        return len(self.w_queue) + len(self.b_expect) + self.h.host.b_owed(self.bank)

    def outstanding(self):
        return (self.ar_queue or self.ar_cur or self.aw_queue or self.aw_cur or self.w_queue
                or any(self.r_expect.values()) or self.b_expect)

    def drive(self):
        rng = self.h.rng
        if self.ar_cur is None and self.ar_queue and rng.random() < self.ar_rate:
            self.ar_cur = self.ar_queue.pop(0)
        if self.aw_cur is None and self.aw_queue and rng.random() < self.aw_rate:
            self.aw_cur = self.aw_queue.pop(0)
        if self.w_cur is None and self.w_queue and rng.random() < self.w_rate:
            self.w_cur = self.w_queue[0][self.w_beat]
        self.r_ready = int(rng.random() < self.r_ready_rate)
        self.b_ready = int(rng.random() < self.b_ready_rate)

    def ar_word(self):
        if self.ar_cur is None:
            return 0
        ident, addr, length = self.ar_cur
        return pack(AX_FIELDS, (ident, addr, length, SIZE_32B, BURST_INCR))

    def aw_word(self):
        if self.aw_cur is None:
            return 0
        ident, addr, length, _tag, _beats = self.aw_cur
        return pack(AX_FIELDS, (ident, addr, length, SIZE_32B, BURST_INCR))

    def w_word(self):
        if self.w_cur is None:
            return 0
        return pack(W_FIELDS, self.w_cur)

    def sample(self, cycle, ar_ready, aw_ready, w_ready, r_valid, r, b_valid, b):
        h = self.h
        if self.ar_cur is not None:
            if ar_ready:
                ident, addr, length = self.ar_cur
                self.r_expect.setdefault(ident, []).append((addr, length, 0))
                h.host.expect_ar(self.bank, self.ar_cur)
                self.ar_cur = None
                self.grants += 1
        elif ar_ready:
            h.fail.add(cycle, f"AR ready to bank {self.bank}, which has no AR")
        if self.aw_cur is not None:
            if aw_ready:
                h.host.expect_aw(self.bank, self.aw_cur)
                self.aw_cur = None
        elif aw_ready:
            h.fail.add(cycle, f"AW ready to bank {self.bank}, which has no AW")
        if self.w_cur is not None:
            if w_ready:
                self.w_cur = None
                self.w_beat += 1
                if self.w_beat == 4:
                    self.w_beat = 0
                    self.w_queue.pop(0)
        elif w_ready:
            h.fail.add(cycle, f"W ready to bank {self.bank}, which has no W")

        if r_valid and self.r_ready:
            ident, data, resp, last = unpack(R_FIELDS, r)
            if ident >> BANK_ID_LSB != self.bank:
                h.fail.add(cycle, f"R of ID {ident:#x} routed to bank {self.bank}")
            elif not self.r_expect.get(ident):
                h.fail.add(cycle, f"bank {self.bank} got an R beat of ID {ident:#x} it did not ask for")
            else:
                addr, length, beat = self.r_expect[ident][0]
                tag = (addr >> 7) * 8
                if data != beat_data(tag, beat) or last != int(beat == length) or resp != (addr >> 7) % 3 % 2 * 2:
                    h.fail.add(cycle, f"bank {self.bank} R beat {beat} of ID {ident:#x} wrong")
                if beat == length:
                    self.r_expect[ident].pop(0)
                    self.reads_done += 1
                else:
                    self.r_expect[ident][0] = (addr, length, beat + 1)
        if b_valid and self.b_ready:
            ident, resp = unpack(B_FIELDS, b)
            if ident >> BANK_ID_LSB != self.bank:
                h.fail.add(cycle, f"B of ID {ident:#x} routed to bank {self.bank}")
            elif not self.b_expect:
                h.fail.add(cycle, f"bank {self.bank} got a B it did not wait for")
            else:
                expected = self.b_expect.pop(0)
                if resp != expected:
                    h.fail.add(cycle, f"bank {self.bank} B response {resp}, expected {expected}")
                self.writes_done += 1


class HostMemory:
    """The host subordinate: random readies, interleaved read data of
    different IDs, write responses in order per ID, and checks of the order
    of AW and W against the banks."""

    def __init__(self, h):
        self.h = h
        self.ar_ready_rate = 0.6
        self.aw_ready_rate = 0.6
        self.w_ready_rate = 0.7
        self.r_rate = 0.7
        self.b_rate = 0.5
        self.stable = {name: Stable(f"host {name}", h.fail) for name in ("AR", "AW", "W")}
        self.reset()

    def reset(self):
        self.ar_expect = [[] for _ in range(N_BANK)]
        self.aw_expect = [[] for _ in range(N_BANK)]
        self.reads = {}
        self.r_order = []
        self.r_cur = None
        self.aw_order = []
        self.w_burst = 0
        self.w_beats = []
        self.w_bursts = []
        self.b_queue = [[] for _ in range(N_BANK)]
        self.b_cur = None
        self.ar_ready = 0
        self.aw_ready = 0
        self.w_ready = 0
        for check in self.stable.values():
            check.reset()

    def b_owed(self, bank):
        return len(self.b_queue[bank])

    def expect_ar(self, bank, ar):
        self.ar_expect[bank].append(ar)

    def expect_aw(self, bank, aw):
        self.aw_expect[bank].append(aw)

    def drive(self, cycle):
        rng = self.h.rng
        self.ar_ready = int(rng.random() < self.ar_ready_rate)
        self.aw_ready = int(rng.random() < self.aw_ready_rate)
        self.w_ready = int(rng.random() < self.w_ready_rate)
        if self.r_cur is None and self.r_order and rng.random() < self.r_rate:
            ident = rng.choice(sorted({ident for ident in self.r_order}))
            addr, length, beat = self.reads[ident][0]
            tag = (addr >> 7) * 8
            resp = (addr >> 7) % 3 % 2 * 2
            self.r_cur = (ident, beat_data(tag, beat), resp, int(beat == length))
        if self.b_cur is None and rng.random() < self.b_rate:
            banks = [bank for bank in range(N_BANK) if self.b_queue[bank] and self.b_queue[bank][0][1] <= cycle]
            if banks:
                bank = rng.choice(banks)
                self.b_cur = (bank, self.b_queue[bank][0][0])
        dut = self.h.dut
        dut.host_ar_ready.value = self.ar_ready
        dut.host_aw_ready.value = self.aw_ready
        dut.host_w_ready.value = self.w_ready
        dut.host_r_valid.value = int(self.r_cur is not None)
        dut.host_r.value = pack(R_FIELDS, self.r_cur) if self.r_cur else 0
        dut.host_b_valid.value = int(self.b_cur is not None)
        dut.host_b.value = pack(B_FIELDS, (self.b_cur[0] << BANK_ID_LSB, self.b_cur[1])) if self.b_cur else 0

    def sample(self, cycle):
        h = self.h
        dut = h.dut
        ar_valid = val(dut.host_ar_valid)
        ar = val(dut.host_ar)
        aw_valid = val(dut.host_aw_valid)
        aw = val(dut.host_aw)
        w_valid = val(dut.host_w_valid)
        w = val(dut.host_w)
        self.stable["AR"].check(cycle, ar_valid, self.ar_ready, ar)
        self.stable["AW"].check(cycle, aw_valid, self.aw_ready, aw)
        self.stable["W"].check(cycle, w_valid, self.w_ready, w)

        if ar_valid and self.ar_ready:
            ident, addr, length, size, burst = unpack(AX_FIELDS, ar)
            bank = ident >> BANK_ID_LSB
            if not self.ar_expect[bank]:
                h.fail.add(cycle, f"host AR {ident:#x} that bank {bank} never issued")
            else:
                want = self.ar_expect[bank].pop(0)
                if (ident, addr, length) != want or size != SIZE_32B or burst != BURST_INCR:
                    h.fail.add(cycle, f"host AR {ident:#x} out of bank {bank}'s order or changed")
                self.reads.setdefault(ident, []).append((addr, length, 0))
                self.r_order.append(ident)

        if aw_valid and self.aw_ready:
            ident, addr, length, size, burst = unpack(AX_FIELDS, aw)
            bank = ident >> BANK_ID_LSB
            if not self.aw_expect[bank]:
                h.fail.add(cycle, f"host AW {ident:#x} that bank {bank} never issued")
            else:
                want = self.aw_expect[bank].pop(0)
                if (ident, addr, length) != want[:3] or size != SIZE_32B or burst != BURST_INCR:
                    h.fail.add(cycle, f"host AW of bank {bank} out of order or changed")
                self.aw_order.append((bank, want[3], addr, want[4]))

        # W may overtake its AW on the host port; the n-th burst belongs to
        # the n-th AW
        if w_valid and self.w_ready:
            self.w_beats.append(unpack(W_FIELDS, w))
            if self.w_beats[-1][2]:
                self.w_bursts.append(self.w_beats)
                self.w_beats = []
            elif len(self.w_beats) == 4:
                h.fail.add(cycle, "host W burst without WLAST on its fourth beat")
        while self.w_burst < min(len(self.aw_order), len(self.w_bursts)):
            bank, tag, addr, expected = self.aw_order[self.w_burst]
            beats = self.w_bursts[self.w_burst]
            if [tuple(beat) for beat in beats] != list(expected):
                h.fail.add(cycle, f"host W burst {self.w_burst} is not bank {bank}'s burst {tag & 0xFFFFF} "
                                  f"of the AW order")
            resp = RESP_SLVERR if (addr >> 7) % 5 == 0 else RESP_OKAY
            self.b_queue[bank].append((resp, cycle + h.rng.randint(1, 20)))
            self.w_burst += 1

        if self.r_cur is not None and val(dut.host_r_ready):
            ident = self.r_cur[0]
            addr, length, beat = self.reads[ident][0]
            if beat == length:
                self.reads[ident].pop(0)
                self.r_order.remove(ident)
            else:
                self.reads[ident][0] = (addr, length, beat + 1)
            self.r_cur = None
        if self.b_cur is not None and val(dut.host_b_ready):
            bank, resp = self.b_cur
            self.b_queue[bank].pop(0)
            h.bank_host[bank].b_expect.append(resp)
            self.b_cur = None


class HostPort:
    """Drives the banks' side of the host channels and checks the unit's
    outputs toward the banks."""

    def __init__(self, h):
        self.h = h
        self.r_stable = Stable("bank R", h.fail)
        self.b_stable = Stable("bank B", h.fail)
        self.grant_log = []
        self.read_rate = 0.0
        self.write_rate = 0.0

    def reset(self):
        self.r_stable.reset()
        self.b_stable.reset()

    def drive(self, cycle):
        h = self.h
        rng = h.rng
        for port in h.bank_host:
            if self.read_rate and rng.random() < self.read_rate and port.reads_open() < READS_OPEN:
                port.add_read()
            if self.write_rate and rng.random() < self.write_rate and port.writes_open() < WRITES_OPEN:
                port.add_write()
            port.drive()
        dut = h.dut
        dut.bank_ar_valid.value = join([int(port.ar_cur is not None) for port in h.bank_host], 1)
        dut.bank_ar.value = join([port.ar_word() for port in h.bank_host], AX_W)
        dut.bank_aw_valid.value = join([int(port.aw_cur is not None) for port in h.bank_host], 1)
        dut.bank_aw.value = join([port.aw_word() for port in h.bank_host], AX_W)
        dut.bank_w_valid.value = join([int(port.w_cur is not None) for port in h.bank_host], 1)
        dut.bank_w.value = join([port.w_word() for port in h.bank_host], W_W)
        dut.bank_r_ready.value = join([port.r_ready for port in h.bank_host], 1)
        dut.bank_b_ready.value = join([port.b_ready for port in h.bank_host], 1)

    def sample(self, cycle):
        h = self.h
        dut = h.dut
        ar_ready = bits(val(dut.bank_ar_ready), N_BANK)
        aw_ready = bits(val(dut.bank_aw_ready), N_BANK)
        w_ready = bits(val(dut.bank_w_ready), N_BANK)
        r_valid_word = val(dut.bank_r_valid)
        b_valid_word = val(dut.bank_b_valid)
        r_valid = bits(r_valid_word, N_BANK)
        b_valid = bits(b_valid_word, N_BANK)
        r = val(dut.bank_r)
        b = val(dut.bank_b)
        if sum(r_valid) > 1 or sum(b_valid) > 1:
            h.fail.add(cycle, "R or B valid to two banks at once")
        r_ready_word = join([port.r_ready for port in h.bank_host], 1)
        b_ready_word = join([port.b_ready for port in h.bank_host], 1)
        self.r_stable.check(cycle, r_valid_word, r_valid_word & r_ready_word, (r_valid_word, r))
        self.b_stable.check(cycle, b_valid_word, b_valid_word & b_ready_word, (b_valid_word, b))

        # Arbitration: a waiting bank is passed over at most twice per other bank
        waiting = [port.ar_cur is not None for port in h.bank_host]
        granted = [bank for bank in range(N_BANK) if ar_ready[bank]]
        if granted:
            self.grant_log.append(granted[0])
            for bank, port in enumerate(h.bank_host):
                if waiting[bank] and bank != granted[0]:
                    port.waited += 1
                    if port.waited > 2 * (N_BANK - 1):
                        h.fail.add(cycle, f"bank {bank} passed over {port.waited} times on AR")
                        port.waited = 0
                else:
                    port.waited = 0

        for bank, port in enumerate(h.bank_host):
            port.sample(cycle, ar_ready[bank], aw_ready[bank], w_ready[bank], r_valid[bank], r,
                        b_valid[bank], b)
        h.host.sample(cycle)

    def outstanding(self):
        h = self.h
        return any(port.outstanding() for port in h.bank_host)


# ---------------------------------------------------------------------------
# Window registers, hold and idle


class Window:
    """rl_csr's side (registers and the held WIN_CTRL write) and the banks'
    window work. A bank registers the hold once, decides new window work only
    while its copy is low, and reports busy from a register one cycle after
    the work reaches P3."""

    def __init__(self, h):
        self.h = h
        self.hold_rate = 0.0
        self.work_rate = 0.0
        self.work_life = (1, 40)
        self.reset()

    def reset(self):
        self.base = 0
        self.limit = 0
        self.enable = 0
        self.hold = 0
        self.release_at = None
        self.hold_rise = None
        self.driven = []
        self.bank_hold_seen = [0] * N_BANK
        self.work = [[] for _ in range(N_BANK)]
        self.busy = [0] * N_BANK
        self.holds_done = 0
        self.longest_hold = 0

    def drive(self, cycle):
        h = self.h
        rng = h.rng
        # Register writes: base and limit only while disabled
        if not self.enable and not self.hold and rng.random() < 0.05:
            self.base = rng.getrandbits(LADDR_W)
            self.limit = rng.getrandbits(LADDR_W)
        if self.release_at is not None and cycle >= self.release_at:
            self.hold = 0
            self.enable ^= 1
            self.release_at = None
            self.holds_done += 1
            self.longest_hold = max(self.longest_hold, cycle - self.hold_rise)
        elif not self.hold and self.release_at is None and self.hold_rate and rng.random() < self.hold_rate:
            self.hold = 1
            self.hold_rise = cycle

        # Banks: new work decided under a low registered hold, busy one cycle
        # after P3
        for bank in range(N_BANK):
            self.work[bank] = [(start, end) for start, end in self.work[bank] if end > cycle]
            if not self.bank_hold_seen[bank] and self.work_rate and rng.random() < self.work_rate:
                self.work[bank].append((cycle, cycle + rng.randint(*self.work_life)))
            self.busy[bank] = int(any(start + 2 <= cycle for start, end in self.work[bank]))
            # work decided at P2 is in P3 next cycle; the busy register shows it one later
        dut = h.dut
        dut.window_base.value = self.base
        dut.window_limit.value = self.limit
        dut.window_enable.value = self.enable
        dut.window_hold.value = self.hold
        dut.window_busy.value = join(self.busy, 1)
        self.driven.append((self.base, self.limit, self.enable, self.hold))
        self.driven = self.driven[-4:]

    def sample(self, cycle):
        h = self.h
        dut = h.dut
        outputs = (val(dut.bank_window_base), val(dut.bank_window_limit),
                   val(dut.bank_window_enable), val(dut.bank_window_hold))
        # The hold toward the banks stays up two cycles after the register's
        if len(self.driven) == 4 and not h.just_reset:
            base, limit, enable, _ = self.driven[-2]
            hold = int(any(entry[3] for entry in self.driven[:-1]))
            if outputs != (base, limit, enable, hold):
                h.fail.add(cycle, f"window registers toward the banks {outputs} are not the inputs a cycle later")
        for bank in range(N_BANK):
            self.bank_hold_seen[bank] = outputs[3]
        idle = val(dut.window_idle)
        if idle:
            if not self.hold:
                h.fail.add(cycle, "window idle without a hold")
            elif cycle - self.hold_rise < HOLD_REACH:
                h.fail.add(cycle, f"window idle {cycle - self.hold_rise} cycles after the hold rose")
            for bank in range(N_BANK):
                if self.work[bank]:
                    h.fail.add(cycle, f"window idle while bank {bank} has window work outstanding")
            if self.release_at is None and self.hold:
                # Like rl_csr: PREADY the next cycle, the write ends one later
                self.release_at = cycle + 2
        if self.hold and cycle - self.hold_rise > 500:
            h.fail.add(cycle, "held WIN_CTRL write never ends")
            self.hold_rise = cycle


# ---------------------------------------------------------------------------
# Write-through errors


class Errors:
    def __init__(self, h):
        self.h = h
        self.rate = 0.0
        self.reset()

    def reset(self):
        self.expect = []
        self.seen = 0

    def drive(self, cycle):
        rng = self.h.rng
        valid = [0] * N_BANK
        events = [0] * N_BANK
        if self.rate and rng.random() < self.rate:
            bank = rng.randrange(N_BANK)
            addr = rng.getrandbits(33) << 7
            valid[bank] = 1
            events[bank] = pack(ERR_FIELDS, (ERR_HOST_WRITE, addr))
            self.expect.append((cycle, ERR_HOST_WRITE, addr))
        # The other banks drive junk under a low valid
        for bank in range(N_BANK):
            if not valid[bank]:
                events[bank] = rng.getrandbits(ERR_W)
        dut = self.h.dut
        dut.wt_err_valid.value = join(valid, 1)
        dut.wt_err.value = join(events, ERR_W)

    def sample(self, cycle):
        h = self.h
        dut = h.dut
        if not val(dut.err_valid):
            return
        cause, addr = unpack(ERR_FIELDS, val(dut.err))
        if not self.expect:
            h.fail.add(cycle, "error reported that no bank raised")
            return
        driven, want_cause, want_addr = self.expect.pop(0)
        if (cause, addr) != (want_cause, want_addr):
            h.fail.add(cycle, f"error {cause}/{addr:#x}, expected {want_cause}/{want_addr:#x}")
        if cycle - driven > 3:
            h.fail.add(cycle, f"error reported {cycle - driven} cycles after the bank raised it")
        self.seen += 1


# ---------------------------------------------------------------------------
# Harness


class Harness:
    def __init__(self, dut, seed=None):
        self.dut = dut
        seed = seed if seed is not None else cocotb.RANDOM_SEED
        self.rng = random.Random(seed)
        self.fail = Failures(dut._log)
        self.cycle = 0
        self.in_reset = True
        self.just_reset = True
        self.reset_edges = 0
        self.reset_over = Event()
        self.tiles = Tiles(self)
        self.banks = SweepBanks(self)
        self.reuse = Reuse(self)
        self.gen = GenMonitor(self)
        self.bank_host = [BankHost(self, bank) for bank in range(N_BANK)]
        self.host = HostMemory(self)
        self.host_port = HostPort(self)
        self.window = Window(self)
        self.errors = Errors(self)

    def components(self):
        return (self.tiles, self.banks, self.reuse, self.gen, *self.bank_host, self.host, self.host_port,
                self.window, self.errors)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps", period_high=PERIOD_HIGH_PS).start(start_high=False))
        dut.rst_n.value = 0
        self._drive_idle()
        cocotb.start_soon(self._loop())
        await self.reset()

    def _drive_idle(self):
        dut = self.dut
        for name in ("window_base", "window_limit", "window_enable", "window_hold", "sys_acq_req",
                     "window_busy", "bank_sweep_active", "sweep_done", "gen_held", "wt_err_valid", "wt_err",
                     "bank_ar_valid", "bank_ar", "bank_r_ready", "bank_aw_valid", "bank_aw", "bank_w_valid",
                     "bank_w", "bank_b_ready", "host_ar_ready", "host_r_valid", "host_r", "host_aw_ready",
                     "host_w_ready", "host_b_valid", "host_b"):
            getattr(dut, name).value = 0

    async def reset(self, cycles=3):
        """rst_n low at exactly `cycles` rising edges. The models start afresh
        in the cycle after the last of them."""
        self.reset_over.clear()
        self.reset_edges = cycles
        self.in_reset = True
        await self.reset_over.wait()
        await RisingEdge(self.dut.clk)

    async def _loop(self):
        dut = self.dut
        rst_low_at_edge = False
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            edge_in_reset = rst_low_at_edge
            # Driven now, sampled at the next edge
            rst_low_at_edge = self.reset_edges > 0
            if rst_low_at_edge:
                self.reset_edges -= 1
                dut.rst_n.value = 0
                # The blocks around the unit reset at the same edge, so their
                # outputs drop only after the first reset edge
                if edge_in_reset:
                    self._drive_idle()
            else:
                if self.in_reset:
                    for component in self.components():
                        component.reset()
                    self.in_reset = False
                    self.just_reset = True
                    self.reset_over.set()
                dut.rst_n.value = 1
                self.tiles.drive(cycle)
                self.banks.drive(cycle)
                self.host_port.drive(cycle)
                self.host.drive(cycle)
                self.window.drive(cycle)
                self.errors.drive(cycle)
            await ReadOnly()
            if edge_in_reset:
                self._check_reset_outputs(cycle)
            if self.in_reset:
                continue
            self.gen.sample(cycle)
            self.host_port.sample(cycle)
            self.window.sample(cycle)
            self.errors.sample(cycle)
            self.just_reset = False

    def _check_reset_outputs(self, cycle):
        dut = self.dut
        high = []
        for name in ("host_r_ready", "host_b_ready", "bank_ar_ready", "bank_aw_ready", "bank_w_ready",
                     "host_ar_valid", "host_aw_valid", "host_w_valid", "bank_r_valid", "bank_b_valid",
                     "sys_acq_done", "sweep_start", "err_valid", "gen", "advance_wait", "window_idle"):
            if val(getattr(dut, name)):
                high.append(name)
        if high:
            self.fail.add(cycle, f"{', '.join(high)} not low after a reset edge")

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def until(self, predicate, limit, what):
        for _ in range(limit):
            if predicate():
                return
            await RisingEdge(self.dut.clk)
        self.fail.add(self.cycle, f"timed out waiting for {what}")

    async def advance(self, cu, limit=200):
        """One system-scope acquire of tile cu, to its done."""
        before = self.tiles.dones[cu]
        self.tiles.request(cu)
        await self.until(lambda: self.tiles.dones[cu] > before, limit, f"the advance of tile {cu}")

    def finish(self):
        assert not self.fail.items, f"{len(self.fail.items)} failures, first: {self.fail.items[0]}"


async def setup(dut):
    h = Harness(dut)
    await h.start()
    return h


# ---------------------------------------------------------------------------
# Generation advance


@cocotb.test()
async def test_advance_shared(dut):
    """Requests of several tiles in one cycle share one advance."""
    h = await setup(dut)
    await h.cycles(5)
    h.tiles.request(0, 2, 3)
    await h.until(lambda: h.tiles.done_count == 3, 100, "three dones")
    assert len(h.reuse.moves) == 1, f"{len(h.reuse.moves)} moves for one shared advance"
    dones = {cycle for _cu, cycle in h.tiles.done_cycles}
    assert len(dones) == 1, f"shared advance answered in cycles {sorted(dones)}"
    assert val(dut.gen) == 1
    # A tile that asks while another waits for its done joins the same move
    # only if it asked before the move
    h.tiles.request(1)
    await h.cycles(1)
    h.tiles.request(0)
    await h.until(lambda: h.tiles.done_count == 5, 100, "two more dones")
    h.finish()


@cocotb.test()
async def test_advance_late_request(dut):
    """A request that arrives after G moved waits for the next advance."""
    h = await setup(dut)
    await h.cycles(5)
    h.tiles.request(0)
    await h.until(lambda: len(h.reuse.moves) == 1, 50, "the first move")
    move_cycle = h.reuse.moves[0][0]
    h.tiles.request(1)
    await h.until(lambda: h.tiles.done_count == 2, 100, "both dones")
    done = dict(h.tiles.done_cycles)
    assert len(h.reuse.moves) == 2, "the late request did not get its own move"
    assert h.reuse.moves[1][0] > done[0], "second move before the first batch was answered"
    assert done[1] > h.reuse.moves[1][0] > move_cycle
    h.finish()


@cocotb.test()
async def test_values_free_after_reset(dut):
    """Every value but 0 is free after reset; 0 needs a sweep once it retired."""
    h = await setup(dut)
    h.banks.sweep_min = h.banks.sweep_max = 2000
    for step in range(N_GEN - 1):
        await h.advance(step % N_CU)
    assert val(dut.gen) == N_GEN - 1
    h.tiles.request(0)
    await h.cycles(80)
    assert val(dut.gen) == N_GEN - 1, "value 0 reused before any sweep ended"
    assert val(dut.advance_wait) and val(dut.scrub_urgent)
    await h.until(lambda: val(dut.gen) == 0, 4000, "the wrap to value 0")
    assert any(sweep["end"] is not None for sweep in h.reuse.sweeps), "wrapped without a finished sweep"
    await h.until(lambda: h.tiles.done_count == N_GEN, 100, "the done of the wrap")
    h.finish()


@cocotb.test()
async def test_reuse_late_holder(dut):
    """Design review R3: a slow host fetch allocated under G=3 just before the
    move keeps 3 from coming back until it has finished and a whole sweep
    started after that has ended."""
    h = await setup(dut)
    h.banks.sweep_min, h.banks.sweep_max = 64, 120
    for _step in range(3):
        await h.advance(0)
    assert val(dut.gen) == 3
    # Bank 2 allocates under 3 in the cycle G moves on, so its held bit
    # rises only after the move, as with a bank's own input register
    h.tiles.request(1)
    await h.until(lambda: val(dut.gen) == 4, 50, "the move off 3")
    late_end = h.cycle + 3000
    h.banks.hold(2, 3, late_end)
    await h.until(lambda: not h.tiles.pending(), 50, "the move's done")
    # Run G round until it wants 3 again
    for step in range(N_GEN - 2):
        await h.advance(step % N_CU, 2500)
    assert val(dut.gen) == 2, f"G is {val(dut.gen)}"
    h.tiles.request(2)
    await h.cycles(40)
    waited_from = h.cycle
    while h.cycle < late_end:
        assert val(dut.gen) == 2, "value 3 reused while a fetch still held it"
        assert val(dut.advance_wait) and val(dut.scrub_urgent), \
            "no urgent flag while the advance waits"
        await h.cycles(50)
    await h.until(lambda: val(dut.gen) == 3, 1000, "reuse of 3 after the holder finished")
    starts = [sweep["start"] for sweep in h.reuse.sweeps if sweep["start"] > late_end]
    assert starts, "3 came back without a sweep after its holder"
    assert waited_from < late_end
    h.finish()


@cocotb.test()
async def test_advance_random(dut):
    """Random advances from all tiles with holders that come and go and sweeps
    of random length: G wraps many times and never meets a value too early."""
    h = await setup(dut)
    h.tiles.rate = 0.02
    h.banks.alloc_rate = 0.05
    h.banks.sweep_min, h.banks.sweep_max = 64, 260
    h.banks.life = (2, 300)
    await h.cycles(30000)
    h.tiles.rate = 0.0
    h.banks.alloc_rate = 0.0
    await h.until(lambda: not h.tiles.pending(), 4000, "the last advances")
    dut._log.info(f"{len(h.reuse.moves)} moves, {h.tiles.done_count} dones, {h.gen.sweep_starts} sweeps, "
                  f"{h.gen.wait_cycles} waiting cycles, longest wait {h.gen.max_wait}")
    assert len(h.reuse.moves) > 3 * N_GEN, "generation did not wrap often enough to test reuse"
    assert h.gen.wait_cycles > 0, "no advance ever waited for a sweep"
    h.finish()


@cocotb.test()
async def test_advance_slow_reporting(dut):
    """Banks that report new holders late (the worst case of an input register,
    P2 and the MSHR allocation) still never see a value reused too early."""
    h = await setup(dut)
    h.banks.GEN_LAG = 4
    h.banks.gen_seen = [0] * (h.banks.GEN_LAG + 1)
    h.tiles.rate = 0.05
    h.banks.alloc_rate = 0.3
    h.banks.life = (1, 6)
    h.banks.sweep_min, h.banks.sweep_max = 64, 70
    await h.cycles(15000)
    h.tiles.rate = 0.0
    h.banks.alloc_rate = 0.0
    await h.until(lambda: not h.tiles.pending(), 4000, "the last advances")
    assert len(h.reuse.moves) > 2 * N_GEN
    h.finish()


# ---------------------------------------------------------------------------
# Host port


@cocotb.test()
async def test_host_reads(dut):
    """AR round robin with random gaps, R routed by ID with interleaved IDs."""
    h = await setup(dut)
    h.host_port.read_rate = 0.1
    await h.cycles(6000)
    h.host_port.read_rate = 0.0
    await h.until(lambda: not h.host_port.outstanding(), 4000, "the reads to drain")
    reads = [port.reads_done for port in h.bank_host]
    dut._log.info(f"reads per bank {reads}")
    assert min(reads) > 100
    h.finish()


@cocotb.test()
async def test_host_writes(dut):
    """AW round robin, W in AW order without interleaving, B routed by ID."""
    h = await setup(dut)
    h.host_port.write_rate = 0.25
    await h.cycles(6000)
    h.host_port.write_rate = 0.0
    await h.until(lambda: not h.host_port.outstanding(), 2000, "the writes to drain")
    writes = [port.writes_done for port in h.bank_host]
    dut._log.info(f"writes per bank {writes}")
    assert min(writes) > 50
    h.finish()


@cocotb.test()
async def test_host_mixed_saturated(dut):
    """Every bank always has reads and writes; the host and the banks stall at
    random. Grants stay fair."""
    h = await setup(dut)
    for port in h.bank_host:
        port.ar_rate = port.aw_rate = port.w_rate = 1.0
        port.r_ready_rate = 0.6
        port.b_ready_rate = 0.6
    h.host.ar_ready_rate = 0.4
    h.host.w_ready_rate = 0.5
    h.host_port.read_rate = 1.0
    h.host_port.write_rate = 1.0
    await h.cycles(5000)
    h.host_port.read_rate = 0.0
    h.host_port.write_rate = 0.0
    await h.until(lambda: not h.host_port.outstanding(), 4000, "the traffic to drain")
    log = h.host_port.grant_log
    shares = [log.count(bank) / len(log) for bank in range(N_BANK)]
    dut._log.info(f"AR grant shares {[round(share, 3) for share in shares]}")
    assert min(shares) > 0.2, f"unfair AR grants {shares}"
    h.finish()


@cocotb.test()
async def test_host_full_speed(dut):
    """With every ready high the host port moves one beat a cycle."""
    h = await setup(dut)
    for port in h.bank_host:
        port.ar_rate = port.aw_rate = port.w_rate = 1.0
        port.r_ready_rate = port.b_ready_rate = 1.0
    h.host.ar_ready_rate = h.host.aw_ready_rate = h.host.w_ready_rate = 1.0
    h.host.r_rate = h.host.b_rate = 1.0
    h.host_port.write_rate = 1.0
    start = h.cycle
    beats = 0
    for _ in range(2000):
        await RisingEdge(dut.clk)
        await ReadOnly()
        beats += val(dut.host_w_valid) & val(dut.host_w_ready)
    h.host_port.write_rate = 0.0
    rate = beats / (h.cycle - start)
    dut._log.info(f"W beats per cycle {rate:.3f}")
    assert rate > 0.9, f"W throughput {rate:.3f}"
    await h.until(lambda: not h.host_port.outstanding(), 4000, "the writes to drain")
    h.finish()


# ---------------------------------------------------------------------------
# Window hold, errors and reset


@cocotb.test()
async def test_hold_idle(dut):
    """Held WIN_CTRL writes end only when no bank has window work, never
    before the hold can have reached the banks."""
    h = await setup(dut)
    h.window.hold_rate = 0.02
    h.window.work_rate = 0.2
    await h.cycles(15000)
    h.window.hold_rate = 0.0
    await h.until(lambda: not h.window.hold, 1000, "the last held write")
    dut._log.info(f"{h.window.holds_done} held writes, longest {h.window.longest_hold} cycles")
    assert h.window.holds_done > 50
    # Without window work a held write ends as soon as the hold has settled
    h.window.work_rate = 0.0
    await h.cycles(60)
    h.window.hold_rate = 1.0
    await h.until(lambda: h.window.hold, 10, "a hold")
    rise = h.window.hold_rise
    await h.until(lambda: not h.window.hold, 30, "an idle hold to end")
    h.window.hold_rate = 0.0
    dut._log.info(f"idle hold took {h.cycle - rise} cycles")
    h.finish()


@cocotb.test()
async def test_error_merge(dut):
    """Write-through errors of every bank reach the register block in order."""
    h = await setup(dut)
    h.errors.rate = 0.3
    await h.cycles(3000)
    h.errors.rate = 0.0
    await h.cycles(10)
    assert not h.errors.expect, f"{len(h.errors.expect)} errors lost"
    assert h.errors.seen > 500
    h.finish()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in the middle of advances, sweeps, host traffic, holds and errors
    abandons everything, and the unit works normally afterwards."""
    h = await setup(dut)
    for round_index in range(5):
        h.tiles.rate = 0.03
        h.banks.alloc_rate = 0.05
        h.banks.sweep_min, h.banks.sweep_max = 64, 150
        h.host_port.read_rate = 0.05
        h.host_port.write_rate = 0.05
        h.window.hold_rate = 0.01
        h.window.work_rate = 0.1
        h.errors.rate = 0.05
        await h.cycles(h.rng.randint(500, 3000))
        if round_index == 4:
            break
        await h.reset(cycles=h.rng.randint(1, 4))
        assert val(dut.gen) == 0, "generation not 0 after reset"
    h.tiles.rate = 0.0
    h.host_port.read_rate = 0.0
    h.host_port.write_rate = 0.0
    h.window.hold_rate = 0.0
    h.errors.rate = 0.0
    h.banks.alloc_rate = 0.0
    await h.until(lambda: not h.tiles.pending() and not h.host_port.outstanding() and not h.window.hold,
                  6000, "the traffic after the last reset to drain")
    assert len(h.reuse.moves) > 0 and sum(port.reads_done for port in h.bank_host) > 0
    h.finish()


@cocotb.test()
async def test_reset_one_cycle(dut):
    """A reset of one cycle resets the unit as a longer one does: first with
    the window enabled and an advance in flight, then at random points of full
    traffic."""
    h = await setup(dut)
    h.banks.sweep_min, h.banks.sweep_max = 64, 150
    for step in range(3):
        await h.advance(step)
    h.window.hold_rate = 1.0
    await h.until(lambda: h.window.hold, 10, "a hold")
    h.window.hold_rate = 0.0
    await h.until(lambda: h.window.enable, 100, "the window enable")
    h.window.work_rate = 0.1
    h.host_port.read_rate = 0.05
    h.host_port.write_rate = 0.05
    h.errors.rate = 0.05
    await h.cycles(200)
    h.tiles.request(1, 2)
    await h.until(lambda: val(dut.gen) == 4, 50, "the move to 4")
    assert h.window.enable and not h.window.hold and h.tiles.pending()
    await h.reset(cycles=1)
    assert val(dut.gen) == 0, "generation not 0 after a one-cycle reset"
    assert not val(dut.bank_window_enable), "window still enabled toward the banks after a one-cycle reset"

    for round_index in range(4):
        h.tiles.rate = 0.03
        h.banks.alloc_rate = 0.05
        h.host_port.read_rate = 0.05
        h.host_port.write_rate = 0.05
        h.window.hold_rate = 0.01
        h.window.work_rate = 0.1
        h.errors.rate = 0.05
        await h.cycles(h.rng.randint(300, 1500))
        if round_index == 3:
            break
        await h.reset(cycles=1)
        assert val(dut.gen) == 0, "generation not 0 after a one-cycle reset"
    h.tiles.rate = 0.0
    h.host_port.read_rate = 0.0
    h.host_port.write_rate = 0.0
    h.window.hold_rate = 0.0
    h.errors.rate = 0.0
    h.banks.alloc_rate = 0.0
    await h.until(lambda: not h.tiles.pending() and not h.host_port.outstanding() and not h.window.hold,
                  6000, "the traffic after the last reset to drain")
    assert len(h.reuse.moves) > 0 and sum(port.reads_done for port in h.bank_host) > 0
    h.finish()
