"""Rillet-L2 memory-ordering tests."""

from bisect import bisect_left
from collections import Counter
from dataclasses import dataclass

import cocotb
from cocotb.triggers import Event, RisingEdge

from rl_env import INIT_CYCLES, Env, blocks_warp, fence, line_of, load, record_figure, store
from rl_types import LINE_BYTES, N_BANK, N_CU, SECTOR_BYTES, Scope, Sem, bank_of
from test_system import WriteThroughs

WORD_BYTES = 4
WORD_MASK = (1 << WORD_BYTES) - 1
SCOPE_TAGS = {Scope.WG: "wg", Scope.DEVICE: "dev", Scope.SYSTEM: "sys"}
SCOPES = (Scope.WG, Scope.DEVICE, Scope.SYSTEM)
BYPASS_SCOPES = (Scope.DEVICE, Scope.SYSTEM)

# Litmus instances per round and their lines
SLOTS = 11
SLOT_WARPS = 4
NOISE_WARPS = tuple(range(SLOTS * SLOT_WARPS, SLOTS * SLOT_WARPS + 4))
POOL_LINES_PER_BANK = 2
FRESH_POOL_EVERY = 10
NOISE_LINES = 48

# Bank congestion
FLOOD_LOADS = 100
FLOOD_WARPS = tuple(range(40, 48))
PAD_WARPS = tuple(range(36, 40))
HOLD_CYCLES = (150, 450)
EPISODES = 32
STALL_STREAK = 40
# Beats that the crossbar queue of one source and bank holds
SOURCE_QUEUE_BEATS = 4
FULL_QUEUE_EPISODES = 12
CONGEST_TIMEOUT = 3000

FENCE_LATENCY_LIMIT = 4
STREAM_BUSY = 75
MIN_COUNTED = 500
POLL_LIMIT = 2000

# Release fences of several warps of one CU: the releasing and the loading warps, idle cycles
# and stores before each fence, and the cycles and share of late fences of each phase
FENCE_WARPS = tuple(range(12))
LOAD_WARPS = tuple(range(24, 48))
LOAD_DEPTH = 6
FENCE_IDLE = (0, 3)
FENCE_STORES = (1, 3)
FENCE_PHASES = ((20_000, 0.0), (10_000, 0.4))
LATE_FENCE_DELAY = (4, 28)
# A fence that waits in the scope engine can be picked in the cycle after its last older
# acknowledgment. A fence reaches the engine's table two cycles after its acceptance, or three
# when another warp's fence is offered to the engine ahead of it.
FENCE_ACK_LEAD = 1
FENCE_TAKE_LEAD = 3
MIN_CONTENDED = 100


# Words and requests


@dataclass(frozen=True)
class Word:
    """A naturally aligned 32-bit word used as a litmus location."""

    line: int
    offset: int

    @property
    def sector(self):
        return self.offset // SECTOR_BYTES


def word_store(warp, word, value, scope=Scope.WG, sem=Sem.RELAXED):
    data = bytearray(LINE_BYTES)
    data[word.offset:word.offset + WORD_BYTES] = value.to_bytes(WORD_BYTES, "little")
    return store(warp, word.line, WORD_MASK << word.offset, data, scope=scope, sem=sem)


def word_load(warp, word, scope=Scope.WG, sem=Sem.RELAXED, sectors=0):
    return load(warp, word.line, scope=scope, sem=sem, sectors=sectors | 1 << word.sector)


def word_value(response, word):
    return int.from_bytes(response.line_bytes()[word.offset:word.offset + WORD_BYTES], "little")


async def answer(issue, what):
    response = await issue.wait()
    assert not response.err, f"{what}: error response"
    return response


class Nonces:
    """Store values that no location has held before."""

    def __init__(self, tag):
        self.count = 0
        self.tag = tag << 24

    def next(self):
        self.count += 1
        return self.tag | self.count


class Lines:
    """Fresh lines of a wanted bank, filled with random bytes before first use."""

    def __init__(self, env, first_la):
        self.env = env
        self.cursor = {bank: first_la for bank in range(N_BANK)}

    def take(self, bank, count=1):
        lines = []
        la = self.cursor[bank]
        while len(lines) < count:
            if bank_of(line_of(la)) == bank:
                lines.append(line_of(la))
            la += 1
        self.cursor[bank] = la
        self.env.fill_random(lines)
        return lines

    def one(self, bank):
        return self.take(bank)[0]

    def word(self, bank, rng):
        return Word(self.one(bank), rng.randrange(LINE_BYTES // WORD_BYTES) * WORD_BYTES)


class Responses:
    """Cycle in which each request answered, taken from the scoreboard."""

    def __init__(self, env):
        self.cycles = {}
        env.sb.add_listener(self._done)

    def _done(self, cu, cycle, req, response):
        # The request is kept with its cycle so that its id is never reused by a later one
        self.cycles[id(req)] = (req, cycle)

    def cycle(self, issue):
        req, cycle = self.cycles.get(id(issue.req), (None, None))
        return cycle if req is issue.req else None


class PortWatch:
    """Records, per CU, the cycles in which a request beat waited for ready and how many of
    them came in a row, and counts the cycles with a response beat."""

    def __init__(self, env):
        self.env = env
        self.stalls = [[] for _ in range(N_CU)]
        self.streak = [0] * N_CU
        self.busy = [0] * N_CU
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            valid = dut.cu_req_valid.value.to_unsigned()
            ready = dut.cu_req_ready.value.to_unsigned()
            rsp = dut.cu_rsp_valid.value.to_unsigned()
            for cu in range(N_CU):
                stalled = valid >> cu & 1 and not ready >> cu & 1
                if stalled:
                    self.stalls[cu].append(self.env.cycle)
                self.streak[cu] = self.streak[cu] + 1 if stalled else 0
                self.busy[cu] += rsp >> cu & 1

    def stalled(self, cu, first, last):
        """A request beat of the CU waited for ready in a cycle from first to last."""
        cycles = self.stalls[cu]
        index = bisect_left(cycles, first)
        return index < len(cycles) and cycles[index] <= last


async def setup(dut, seed, latency=0):
    env = Env(dut, seed)
    # These tests expect the scope engine, whatever the module flag says
    env.sb.scope_built = True
    await env.start(latency)
    await env.cycles(INIT_CYCLES + 2)
    return env


def random_timing(env, pauses=0.1, gaps=0.2, latency=(0, 120)):
    env.set_axi_pauses(pauses)
    env.set_cu_delays(gaps, gap_max=6, beat_gap_prob=gaps / 3)
    cocotb.start_soon(env.vary_latency(500, *latency))


# Synchronization of one thread and the ordering it gives


@dataclass(frozen=True)
class Sync:
    """How a litmus thread orders its two accesses: none, a load-acquire, a store-release or a
    fence between them."""

    kind: str = "none"
    scope: int = Scope.DEVICE


NONE = Sync()


def lacq(scope):
    return Sync("ld.acq", scope)


def srel(scope):
    return Sync("st.rel", scope)


def facq(scope):
    return Sync("fence.acq", scope)


def frel(scope):
    return Sync("fence.rel", scope)


def far(scope):
    return Sync("fence.acq_rel", scope)


FENCE_SEMS = {"fence.acq": Sem.ACQUIRE, "fence.rel": Sem.RELEASE, "fence.acq_rel": Sem.ACQ_REL}


def is_fence(sync):
    return sync.kind in FENCE_SEMS


# Every release waits for the warp's older store acknowledgments and load grants whatever its
# scope. A device or system acquire fence waits for older load grants and clears the L1, a
# workgroup acquire fence completes at once, and every acquire or fence blocks its warp.


def stores_ordered(sync):
    """The first store is performed before the second one reaches the L2."""
    return sync.kind in ("st.rel", "fence.rel", "fence.acq_rel")


def loads_ordered(sync, second_scope):
    """The second load reads the L2 after the first one was ordered at its bank, and it cannot
    be served by an L1 copy older than that."""
    bypass = second_scope != Scope.WG
    clears = sync.scope != Scope.WG
    if sync.kind in ("ld.acq", "fence.acq_rel"):
        return bypass or clears
    if sync.kind == "fence.acq":
        return clears
    if sync.kind == "fence.rel":
        return bypass
    return False


def load_store_ordered(sync):
    """The load is ordered at its bank before the store reaches the L2."""
    if sync.kind == "fence.acq":
        return sync.scope != Scope.WG
    return sync.kind in ("ld.acq", "st.rel", "fence.rel", "fence.acq_rel")


def store_load_ordered(sync, load_scope):
    """The load reads the L2 after the store was performed, and not from an older L1 copy."""
    if sync.kind == "fence.rel":
        return load_scope != Scope.WG
    if sync.kind == "fence.acq_rel":
        return load_scope != Scope.WG or sync.scope != Scope.WG
    return False


# Litmus programs


@dataclass
class Step:
    kind: str
    loc: str = ""
    scope: int = None
    sem: int = Sem.RELAXED
    reg: str = ""

    def __str__(self):
        if self.kind == "fence":
            names = {Sem.ACQUIRE: "acq", Sem.RELEASE: "rel", Sem.ACQ_REL: "acq_rel"}
            return f"fence.{names[self.sem]}.{SCOPE_TAGS[self.scope]}"
        text = f"{self.kind} {self.loc}"
        if self.sem == Sem.ACQUIRE:
            text = f"ld.acq {self.loc}"
        elif self.sem == Sem.RELEASE:
            text = f"st.rel {self.loc}"
        if self.scope is not None and (self.kind == "ld" or self.sem != Sem.RELAXED):
            text += f".{SCOPE_TAGS[self.scope]}"
        return text


def sync_fence(sync):
    return Step("fence", scope=sync.scope, sem=FENCE_SEMS[sync.kind])


def store_pair(first, second, sync):
    """Store first, then second, ordered by sync. Relaxed stores take a random scope."""
    steps = [Step("st", first)]
    if sync.kind == "st.rel":
        return steps + [Step("st", second, sync.scope, Sem.RELEASE)]
    if is_fence(sync):
        steps.append(sync_fence(sync))
    return steps + [Step("st", second)]


def load_pair(first, second, sync, first_scope, second_scope, suffix=""):
    if sync.kind == "ld.acq":
        steps = [Step("ld", first, sync.scope, Sem.ACQUIRE, reg=first + suffix)]
    else:
        steps = [Step("ld", first, first_scope, reg=first + suffix)]
    if is_fence(sync):
        steps.append(sync_fence(sync))
    return steps + [Step("ld", second, second_scope, reg=second + suffix)]


@dataclass
class Variant:
    label: str
    threads: list
    regs: tuple
    forbidden: frozenset
    same_cu: bool = False
    readers: tuple = ()

    def __post_init__(self):
        if self.same_cu:
            # Loads of other warps can pass a parked store-release, so the one-CU rule holds
            # only for programs without one
            assert all(step.sem != Sem.RELEASE or step.kind == "fence"
                       for thread in self.threads for step in thread), self.label


def describe(threads, same_cu):
    where = "one CU" if same_cu else "CUs apart"
    return f"{where}: " + " | ".join("; ".join(str(step) for step in thread) for thread in threads)


def mp_variant(producer, consumer, flag_scope=Scope.WG, data_scope=Scope.WG, same_cu=False):
    threads = [store_pair("X", "F", producer), load_pair("F", "X", consumer, flag_scope, data_scope)]
    ordered = same_cu or (stores_ordered(producer) and loads_ordered(consumer, data_scope))
    return Variant(describe(threads, same_cu), threads, ("F", "X"),
                   frozenset({(1, 0)}) if ordered else frozenset(), same_cu, readers=(1,))


def sb_thread(own, other, sync, load_scope):
    if sync.kind == "st.rel":
        return [Step("st", own, sync.scope, Sem.RELEASE), Step("ld", other, sync.scope, Sem.ACQUIRE, reg=other)]
    steps = [Step("st", own)]
    if is_fence(sync):
        steps.append(sync_fence(sync))
    return steps + [Step("ld", other, load_scope, reg=other)]


def sb_variant(first, second, first_scope, second_scope, same_cu=False):
    threads = [sb_thread("X", "Y", first, first_scope), sb_thread("Y", "X", second, second_scope)]
    ordered = same_cu or (store_load_ordered(first, first_scope) and store_load_ordered(second, second_scope))
    return Variant(describe(threads, same_cu), threads, ("Y", "X"),
                   frozenset({(0, 0)}) if ordered else frozenset(), same_cu, readers=(0, 1))


def lb_thread(own, other, sync, load_scope):
    if sync.kind == "ld.acq":
        steps = [Step("ld", other, sync.scope, Sem.ACQUIRE, reg=other)]
    else:
        steps = [Step("ld", other, load_scope, reg=other)]
    if sync.kind == "st.rel":
        return steps + [Step("st", own, sync.scope, Sem.RELEASE)]
    if is_fence(sync):
        steps.append(sync_fence(sync))
    return steps + [Step("st", own)]


def lb_variant(first, second, first_scope=Scope.WG, second_scope=Scope.DEVICE, same_cu=False):
    threads = [lb_thread("Y", "X", first, first_scope), lb_thread("X", "Y", second, second_scope)]
    ordered = same_cu or (load_store_ordered(first) and load_store_ordered(second))
    return Variant(describe(threads, same_cu), threads, ("X", "Y"),
                   frozenset({(1, 1)}) if ordered else frozenset(), same_cu, readers=(0, 1))


def iriw_variant(first, second, first_scopes=(Scope.WG, Scope.WG), second_scopes=(Scope.WG, Scope.WG)):
    threads = [[Step("st", "X")], [Step("st", "Y")],
               load_pair("X", "Y", first, first_scopes[0], second_scopes[0], "2"),
               load_pair("Y", "X", second, first_scopes[1], second_scopes[1], "3")]
    ordered = loads_ordered(first, second_scopes[0]) and loads_ordered(second, second_scopes[1])
    return Variant(describe(threads, False), threads, ("X2", "Y2", "Y3", "X3"),
                   frozenset({(1, 0, 1, 0)}) if ordered else frozenset(), readers=(2, 3))


WG, DEV, SYS = Scope.WG, Scope.DEVICE, Scope.SYSTEM

MP_VARIANTS = [
    mp_variant(NONE, NONE, WG, WG),
    mp_variant(NONE, NONE, DEV, DEV),
    mp_variant(NONE, NONE, WG, WG, same_cu=True),
    mp_variant(NONE, lacq(WG), data_scope=WG, same_cu=True),
    mp_variant(frel(WG), facq(WG), WG, WG, same_cu=True),
    mp_variant(NONE, lacq(DEV), data_scope=WG),
    mp_variant(srel(DEV), NONE, WG, WG),
    mp_variant(srel(WG), lacq(DEV), data_scope=WG),
    mp_variant(srel(DEV), lacq(DEV), data_scope=WG),
    mp_variant(srel(SYS), lacq(SYS), data_scope=DEV),
    mp_variant(srel(DEV), lacq(WG), data_scope=WG),
    mp_variant(srel(DEV), lacq(WG), data_scope=DEV),
    mp_variant(srel(DEV), facq(DEV), WG, WG),
    mp_variant(frel(DEV), facq(DEV), DEV, WG),
    mp_variant(frel(WG), facq(DEV), WG, WG),
    mp_variant(frel(DEV), facq(WG), WG, WG),
    mp_variant(frel(SYS), facq(SYS), WG, SYS),
    mp_variant(far(DEV), far(DEV), WG, WG),
    mp_variant(frel(DEV), frel(DEV), WG, DEV),
    mp_variant(frel(DEV), lacq(DEV), data_scope=WG),
]

SB_VARIANTS = [
    sb_variant(NONE, NONE, WG, WG),
    sb_variant(NONE, NONE, DEV, DEV),
    sb_variant(NONE, NONE, WG, DEV, same_cu=True),
    sb_variant(far(WG), far(WG), WG, WG, same_cu=True),
    sb_variant(srel(DEV), srel(DEV), DEV, DEV),
    sb_variant(srel(WG), srel(SYS), WG, WG),
    sb_variant(frel(DEV), frel(DEV), DEV, DEV),
    sb_variant(frel(WG), frel(SYS), DEV, SYS),
    sb_variant(frel(DEV), frel(DEV), WG, WG),
    sb_variant(far(DEV), far(DEV), WG, WG),
    sb_variant(far(WG), far(WG), WG, WG),
    sb_variant(far(SYS), frel(DEV), WG, DEV),
    sb_variant(far(DEV), NONE, WG, DEV),
    sb_variant(facq(DEV), facq(DEV), DEV, DEV),
]

LB_VARIANTS = [
    lb_variant(NONE, NONE, WG, WG),
    lb_variant(NONE, NONE, DEV, DEV),
    lb_variant(NONE, NONE, WG, DEV, same_cu=True),
    lb_variant(frel(WG), facq(WG), WG, WG, same_cu=True),
    lb_variant(srel(DEV), lacq(DEV)),
    lb_variant(srel(WG), lacq(WG), WG, WG),
    lb_variant(srel(SYS), srel(DEV), DEV, WG),
    lb_variant(frel(DEV), facq(DEV), WG, DEV),
    lb_variant(frel(WG), facq(WG), WG, WG),
    lb_variant(far(WG), lacq(SYS), DEV, DEV),
    lb_variant(facq(DEV), facq(SYS), WG, WG),
    lb_variant(srel(DEV), NONE, WG, DEV),
    lb_variant(NONE, lacq(DEV), DEV, WG),
]

IRIW_VARIANTS = [
    iriw_variant(NONE, NONE),
    iriw_variant(NONE, NONE, (DEV, DEV), (DEV, DEV)),
    iriw_variant(lacq(DEV), lacq(DEV), second_scopes=(WG, WG)),
    iriw_variant(lacq(WG), lacq(WG), second_scopes=(DEV, SYS)),
    iriw_variant(lacq(WG), lacq(WG), second_scopes=(WG, WG)),
    iriw_variant(facq(DEV), facq(DEV), (WG, DEV), (WG, WG)),
    iriw_variant(facq(WG), facq(WG), (DEV, DEV), (DEV, DEV)),
    iriw_variant(frel(DEV), frel(WG), (WG, DEV), (DEV, DEV)),
    iriw_variant(lacq(SYS), far(DEV), (WG, WG), (SYS, WG)),
    iriw_variant(lacq(DEV), NONE, (WG, DEV), (WG, DEV)),
]


# Litmus runner


class Tally:
    """Outcomes seen per variant, and the forbidden ones with their details."""

    def __init__(self, name, variants):
        self.name = name
        self.variants = variants
        self.counts = {variant.label: Counter() for variant in variants}
        self.failures = []
        self.instances = 0

    def add(self, variant, outcome, detail):
        self.instances += 1
        self.counts[variant.label][outcome] += 1
        if outcome in variant.forbidden:
            self.failures.append(f"{variant.label}: outcome {outcome} ({detail})")

    def report(self, log):
        log.info("%s: %d instances; outcome bits are 1 where a load returned the store of its round",
                 self.name, self.instances)
        for variant in self.variants:
            counts = self.counts[variant.label]
            seen = ", ".join(f"{''.join(map(str, outcome))}: {count}" for outcome, count in sorted(counts.items()))
            banned = ", ".join("".join(map(str, outcome)) for outcome in sorted(variant.forbidden)) or "none"
            log.info("  %-88s regs %s forbidden %s seen %s", variant.label, ",".join(variant.regs), banned, seen)

    def check(self):
        shown = "; ".join(self.failures[:6])
        assert not self.failures, f"{self.name}: {len(self.failures)} forbidden outcomes: {shown}"


class Slot:
    """Lines and warps of one litmus instance position."""

    def __init__(self, index, lines):
        self.index = index
        self.lines = lines
        self.pool = None
        self.uses = 0

    def refresh(self):
        self.pool = {bank: self.lines.take(bank, POOL_LINES_PER_BANK) for bank in range(N_BANK)}

    def warp(self, order):
        return self.index * SLOT_WARPS + order

    def words(self, names, rng):
        """Words for the locations of one round: mostly in different banks, sometimes in one bank
        or in two sectors of one line."""
        if self.pool is None or self.uses % FRESH_POOL_EVERY == 0:
            self.refresh()
        self.uses += 1
        layout = rng.choices(("banks", "bank", "line"), (6, 2, 2))[0]
        banks = rng.sample(range(N_BANK), len(names))
        if layout == "bank":
            banks = [banks[0]] * len(names)
        words = {}
        used = set()
        for name, bank in zip(names, banks):
            if layout == "line" and words:
                line = next(iter(words.values())).line
                sectors = [sector for sector in range(4) if sector not in used] or [0]
                sector = rng.choice(sectors)
            else:
                line = rng.choice([candidate for candidate in self.pool[bank]
                                   if candidate not in {word.line for word in words.values()}])
                sector = rng.randrange(4)
            used.add(sector)
            words[name] = Word(line, sector * SECTOR_BYTES + rng.randrange(SECTOR_BYTES // WORD_BYTES) * WORD_BYTES)
        return words


async def run_steps(env, cu, warp, steps, words, values, rng, start, gap, spoiler=False):
    """Issue one thread's steps in order. A warp waits for the response of an acquire or a fence
    only, as a CU does. Returns the value of each load register."""
    await env.cycles(start)
    loads = []
    for step in steps:
        if step.kind == "fence":
            req = fence(warp, sem=step.sem, scope=step.scope)
        elif step.kind == "st":
            scope = step.scope if step.scope is not None else rng.choice(SCOPES)
            req = word_store(warp, words[step.loc], values[step.loc], scope, step.sem)
        else:
            extra = rng.getrandbits(4) if rng.random() < 0.3 and not spoiler else 0
            req = word_load(warp, words[step.loc], step.scope, step.sem, sectors=extra)
        blocking = blocks_warp(req)
        issue = env.submit(cu, req)
        if blocking:
            await answer(issue, f"cu {cu} warp {warp} {step}")
        if step.kind == "ld":
            loads.append((step, issue))
        if gap and rng.random() < 0.5:
            await env.cycles(rng.randint(1, gap))
    result = {}
    for step, issue in loads:
        response = await answer(issue, f"cu {cu} warp {warp} {step}")
        result[step.reg] = word_value(response, words[step.loc])
    return result


async def run_noise(env, rng, cu, lines, count):
    for _ in range(count):
        warp = rng.choice(NOISE_WARPS)
        line = rng.choice(lines)
        if rng.random() < 0.4:
            be = rng.getrandbits(LINE_BYTES) & rng.getrandbits(LINE_BYTES)
            req = store(warp, line, be, rng.randbytes(LINE_BYTES), sectors=0xF)
        else:
            req = load(warp, line, scope=rng.choice(SCOPES), sectors=rng.randint(1, 15))
        env.submit(cu, req)
        await env.cycles(rng.randint(0, 6))


def place(variant, rng):
    """CU of each thread: one CU for all, else different CUs for threads that talk."""
    count = len(variant.threads)
    if variant.same_cu:
        return [rng.randrange(N_CU)] * count
    if count == 2:
        return rng.sample(range(N_CU), 2)
    cus = [None] * count
    readers = rng.sample(range(N_CU), 2)
    cus[variant.readers[0]], cus[variant.readers[1]] = readers
    for index in range(count):
        if cus[index] is None:
            cus[index] = rng.randrange(N_CU)
    return cus


async def run_instance(env, rng, slot, variant, nonces, tally):
    names = sorted({step.loc for thread in variant.threads for step in thread if step.loc})
    words = slot.words(names, rng)
    values = {name: nonces.next() for name in names}
    cus = place(variant, rng)
    orders = Counter()
    tasks = []
    spread = rng.choice((0, 8, 40, 120))
    gap = rng.choice((0, 3, 10))
    for thread, cu in zip(variant.threads, cus):
        warp = slot.warp(orders[cu])
        orders[cu] += 1
        tasks.append(cocotb.start_soon(run_steps(env, cu, warp, thread, words, values, rng,
                                                 rng.randint(0, spread), gap)))

    # Another warp of a reading CU fills its L1 with a location at some point
    if rng.random() < 0.5:
        cu = cus[rng.choice(variant.readers)]
        name = rng.choice(names)
        step = Step("ld", name, Scope.WG, reg="spoiler")
        tasks.append(cocotb.start_soon(run_steps(env, cu, slot.warp(orders[cu]), [step], words, values, rng,
                                                 rng.randint(0, spread + 20), 0, spoiler=True)))
    results = {}
    for task in tasks:
        results.update(await task)
    locations = {step.reg: step.loc for thread in variant.threads for step in thread if step.reg}
    outcome = tuple(int(results[reg] == values[locations[reg]]) for reg in variant.regs)
    detail = ", ".join(f"{name} {word.line + word.offset:#x}={values[name]:#x}" for name, word in words.items())
    detail += " read " + ", ".join(f"{reg}={results[reg]:#x}" for reg in variant.regs) + f" on CUs {cus}"
    tally.add(variant, outcome, detail)


async def run_litmus(dut, seed, name, variants, rounds):
    env = await setup(dut, seed)
    rng = env.rng
    lines = Lines(env, 0x100000)
    noise_lines = [line for bank in range(N_BANK) for line in lines.take(bank, NOISE_LINES // N_BANK)]
    slots = [Slot(index, lines) for index in range(SLOTS)]
    nonces = Nonces(0xA5)
    tally = Tally(name, variants)
    random_timing(env)

    for _ in range(rounds):
        tasks = [cocotb.start_soon(run_instance(env, rng, slot, rng.choice(variants), nonces, tally))
                 for slot in slots]
        noise = rng.choice((0, 0, 8, 24))
        for cu in range(N_CU):
            if noise:
                tasks.append(cocotb.start_soon(run_noise(env, rng, cu, noise_lines, rng.randint(0, noise))))
        for task in tasks:
            await task
    await env.finish()
    tally.report(dut._log)
    tally.check()


LITMUS_ROUNDS = 220


@cocotb.test()
async def test_litmus_mp(dut):
    await run_litmus(dut, 401, "message passing", MP_VARIANTS, LITMUS_ROUNDS)


@cocotb.test()
async def test_litmus_sb(dut):
    await run_litmus(dut, 402, "store buffering", SB_VARIANTS, LITMUS_ROUNDS)


@cocotb.test()
async def test_litmus_lb(dut):
    await run_litmus(dut, 403, "load buffering", LB_VARIANTS, LITMUS_ROUNDS)


@cocotb.test()
async def test_litmus_iriw(dut):
    await run_litmus(dut, 404, "IRIW", IRIW_VARIANTS, LITMUS_ROUNDS)


# System scope: the host as a litmus thread. A host write or read acts on host memory at once,
# in program order. Window lines keep the L2 coherent for CU stores, and one bank writes them
# through in the order they were performed, so a host observer agrees with the compute units
# only about locations of one bank.

WINDOW_BASE = 0x80_0000_0000
HOST_POLL_CYCLES = 1000


class HostLines(Lines):
    """Fresh window lines of a wanted bank, filled in host memory."""

    def take(self, bank, count=1):
        lines = []
        la = self.cursor[bank]
        while len(lines) < count:
            if bank_of(line_of(la)) == bank:
                lines.append(line_of(la))
            la += 1
        self.cursor[bank] = la
        self.env.host_fill_random(lines)
        return lines


@dataclass
class SystemVariant:
    label: str
    threads: list
    hosts: frozenset
    regs: tuple
    forbidden: frozenset
    layout: str = "any"


def host_writes(first, second):
    return [Step("hst", first), Step("hst", second)]


def host_reads(first, second, suffix=""):
    return [Step("hld", first, reg=first + suffix), Step("hld", second, reg=second + suffix)]


def host_text(step):
    return f"{'host st' if step.kind == 'hst' else 'host ld'} {step.loc}"


def describe_system(threads, hosts, layout):
    where = {"any": "any banks", "bank": "one bank", "banks": "two banks"}[layout]
    return f"{where}: " + " | ".join("; ".join(host_text(step) if index in hosts else str(step) for step in thread)
                                     for index, thread in enumerate(threads))


def mp_to_host_variant(producer):
    threads = [store_pair("X", "F", producer), host_reads("F", "X")]
    forbidden = frozenset({(1, 0)}) if stores_ordered(producer) else frozenset()
    return SystemVariant(describe_system(threads, {1}, "any"), threads, frozenset({1}), ("F", "X"), forbidden)


def mp_from_host_variant(consumer, flag_scope=Scope.SYSTEM, data_scope=Scope.WG):
    threads = [host_writes("X", "F"), load_pair("F", "X", consumer, flag_scope, data_scope)]

    # The acquire's own read of the flag comes before its generation advance
    ordered = consumer.kind == "ld.acq" and consumer.scope == Scope.SYSTEM
    forbidden = frozenset({(1, 0)}) if ordered else frozenset()
    return SystemVariant(describe_system(threads, {0}, "any"), threads, frozenset({0}), ("F", "X"), forbidden)


def iriw_host_variant(sync, first_scope, second_scope, layout):
    threads = [[Step("st", "X")], [Step("st", "Y")], load_pair("X", "Y", sync, first_scope, second_scope, "2"),
               host_reads("Y", "X", "3")]
    ordered = layout == "bank" and loads_ordered(sync, second_scope)
    forbidden = frozenset({(1, 0, 1, 0)}) if ordered else frozenset()
    return SystemVariant(describe_system(threads, {3}, layout), threads, frozenset({3}), ("X2", "Y2", "Y3", "X3"),
                         forbidden, layout)


SYSTEM_MP_VARIANTS = [
    mp_to_host_variant(NONE),
    mp_to_host_variant(srel(SYS)),
    mp_to_host_variant(srel(DEV)),
    mp_to_host_variant(srel(WG)),
    mp_to_host_variant(frel(SYS)),
    mp_to_host_variant(frel(WG)),
    mp_to_host_variant(far(SYS)),
    mp_from_host_variant(NONE, SYS, SYS),
    mp_from_host_variant(NONE, DEV, WG),
    mp_from_host_variant(lacq(SYS), data_scope=WG),
    mp_from_host_variant(lacq(SYS), data_scope=DEV),
    mp_from_host_variant(lacq(SYS), data_scope=SYS),
    mp_from_host_variant(lacq(DEV), data_scope=DEV),
    mp_from_host_variant(facq(SYS), SYS, WG),
]

SYSTEM_IRIW_VARIANTS = [
    iriw_host_variant(NONE, DEV, DEV, "bank"),
    iriw_host_variant(NONE, WG, WG, "bank"),
    iriw_host_variant(lacq(DEV), WG, WG, "bank"),
    iriw_host_variant(lacq(SYS), WG, WG, "bank"),
    iriw_host_variant(facq(SYS), WG, WG, "bank"),
    iriw_host_variant(NONE, DEV, DEV, "banks"),
    iriw_host_variant(lacq(SYS), WG, DEV, "banks"),
]


def system_words(slot, names, rng, layout):
    """Words of one round: in one bank, in different banks, or either."""
    if slot.pool is None or slot.uses % FRESH_POOL_EVERY == 0:
        slot.refresh()
    slot.uses += 1
    if layout == "any":
        layout = rng.choice(("bank", "banks"))
    banks = rng.sample(range(N_BANK), len(names))
    if layout == "bank":
        banks = [banks[0]] * len(names)
    words = {}
    for name, bank in zip(names, banks):
        taken = {word.line: word.sector for word in words.values()}
        line = rng.choice(slot.pool[bank])
        sectors = [sector for sector in range(4) if taken.get(line) != sector]
        sector = rng.choice(sectors)
        words[name] = Word(line, sector * SECTOR_BYTES + rng.randrange(SECTOR_BYTES // WORD_BYTES) * WORD_BYTES)
    return words


async def run_host_steps(env, steps, words, values, rng, start, gap, poll):
    """A host thread. With poll set, its first read repeats until it returns the value of its
    round or HOST_POLL_CYCLES have passed, because write-throughs take a host round trip and a
    single early read would nearly always see the old value."""
    await env.cycles(start)
    result = {}
    polled = not poll
    for step in steps:
        word = words[step.loc]
        addr = word.line + word.offset
        if step.kind == "hst":
            env.host_write(addr, values[step.loc].to_bytes(WORD_BYTES, "little"))
        else:
            value = int.from_bytes(env.host_read(addr, WORD_BYTES), "little")
            began = env.cycle
            while not polled and value != values[step.loc] and env.cycle - began < HOST_POLL_CYCLES:
                await env.cycles(rng.randint(1, 6))
                value = int.from_bytes(env.host_read(addr, WORD_BYTES), "little")
            polled = True
            result[step.reg] = value
        if gap and rng.random() < 0.5:
            await env.cycles(rng.randint(1, gap))
    return result


async def run_system_instance(env, rng, slot, variant, nonces, tally):
    names = sorted({step.loc for thread in variant.threads for step in thread if step.loc})
    words = system_words(slot, names, rng, variant.layout)
    values = {name: nonces.next() for name in names}
    cus = rng.sample(range(N_CU), N_CU)
    orders = Counter()
    tasks = []
    spread = rng.choice((0, 8, 40, 120))
    gap = rng.choice((0, 3, 10))
    for index, thread in enumerate(variant.threads):
        if index in variant.hosts:
            poll = rng.random() < 0.5
            tasks.append(cocotb.start_soon(run_host_steps(env, thread, words, values, rng, rng.randint(0, spread),
                                                          gap, poll)))
            continue
        cu = cus[index % N_CU]
        warp = slot.warp(orders[cu])
        orders[cu] += 1
        tasks.append(cocotb.start_soon(run_steps(env, cu, warp, thread, words, values, rng,
                                                 rng.randint(0, spread), gap)))
    results = {}
    for task in tasks:
        results.update(await task)
    locations = {step.reg: step.loc for thread in variant.threads for step in thread if step.reg}
    outcome = tuple(int(results[reg] == values[locations[reg]]) for reg in variant.regs)
    detail = ", ".join(f"{name} {word.line + word.offset:#x}={values[name]:#x}" for name, word in words.items())
    detail += " read " + ", ".join(f"{reg}={results[reg]:#x}" for reg in variant.regs)
    tally.add(variant, outcome, detail)


async def run_system_litmus(dut, seed, name, variants, rounds):
    env = await setup(dut, seed)
    await env.program_window(WINDOW_BASE, WINDOW_BASE + (1 << 32) - LINE_BYTES)
    rng = env.rng
    lines = HostLines(env, WINDOW_BASE >> 7)
    slots = [Slot(index, lines) for index in range(SLOTS)]
    nonces = Nonces(0xB7)
    tally = Tally(name, variants)
    write_throughs = WriteThroughs(env)
    random_timing(env)
    cocotb.start_soon(env.vary_host_latency(500, 0, 150))

    for _ in range(rounds):
        tasks = [cocotb.start_soon(run_system_instance(env, rng, slot, rng.choice(variants), nonces, tally))
                 for slot in slots]
        for task in tasks:
            await task
    await env.finish()
    tally.report(dut._log)
    tally.check()
    write_throughs.check()


@cocotb.test()
async def test_litmus_system_mp(dut):
    await run_system_litmus(dut, 405, "message passing with the host", SYSTEM_MP_VARIANTS, LITMUS_ROUNDS)


@cocotb.test()
async def test_litmus_system_iriw(dut):
    await run_system_litmus(dut, 406, "IRIW with a host observer", SYSTEM_IRIW_VARIANTS, LITMUS_ROUNDS)


# Congested bank


class Congestion:
    """Holds the reads of one DRAM port and floods one of its banks with misses from one CU. Once
    that CU has waited for ready long enough, the bank takes no request from any CU until the
    hold is released."""

    def __init__(self, env, lines, watch, bank=0, flood_cu=3):
        self.env = env
        self.lines = lines
        self.watch = watch
        self.bank = bank
        self.flood_cu = flood_cu
        self.released = None

    async def start(self):
        env = self.env
        env.hold_dram_reads(1 << (self.bank >> 1))
        for index, line in enumerate(self.lines.take(self.bank, FLOOD_LOADS)):
            env.submit(self.flood_cu, load(FLOOD_WARPS[index % len(FLOOD_WARPS)], line, scope=Scope.DEVICE))
        start = env.cycle
        while self.watch.streak[self.flood_cu] < STALL_STREAK:
            await RisingEdge(env.dut.clk)
            assert env.cycle - start < CONGEST_TIMEOUT, f"bank {self.bank} still takes requests after the flood"
        self.released = None

    def release(self):
        self.env.hold_dram_reads(0)
        self.released = self.env.cycle


FREE_BANKS = (2, 3)


async def acquire_poll(env, rng, cu, warp, word, value, how, scope, writer, responses):
    """Read word with an acquire until it holds value: a load-acquire, or a bypass load followed
    by an acquire fence. Gives up only on a poll accepted after the writer's store answered,
    which the scoreboard requires to return it. Returns whether the value was seen."""
    for _ in range(POLL_LIMIT):
        if how == "ld.acq":
            issue = env.submit(cu, word_load(warp, word, scope, Sem.ACQUIRE))
            response = await answer(issue, f"cu {cu} warp {warp} poll")
        else:
            issue = env.submit(cu, word_load(warp, word, rng.choice(BYPASS_SCOPES)))
            await answer(env.submit(cu, fence(warp, Sem.ACQUIRE, scope)), f"cu {cu} warp {warp} poll fence")
            response = await answer(issue, f"cu {cu} warp {warp} poll")
        if word_value(response, word) == value:
            return True
        written = responses.cycle(writer) if writer is not None else None
        if written is not None and written < issue.accept_cycle:
            return False
        await env.cycles(rng.randint(1, 8))
    raise AssertionError(f"cu {cu} warp {warp}: {word.line + word.offset:#x} never read {value:#x}")


def random_acquire(rng):
    return rng.choice(("ld.acq", "fence")), rng.choice(BYPASS_SCOPES)


class Directed:
    """State shared by the directed tests: lines, values, response cycles and a port monitor."""

    def __init__(self, env, tag):
        self.env = env
        self.rng = env.rng
        self.lines = Lines(env, 0x200000)
        self.nonces = Nonces(tag)
        self.responses = Responses(env)
        self.watch = PortWatch(env)
        self.congestion = Congestion(env, self.lines, self.watch)
        self.seen = Counter()
        self.failures = []

    def fail(self, text):
        self.failures.append(text)

    def report(self, name):
        log = self.env.dut._log
        log.info("%s: %s", name, ", ".join(f"{key} {count}" for key, count in sorted(self.seen.items())))
        assert not self.failures, f"{name}: {len(self.failures)} failures: " + "; ".join(self.failures[:6])

    def free_word(self):
        return self.lines.word(self.rng.choice(FREE_BANKS), self.rng)

    def pad(self, cu, most=2):
        """Requests of other warps ahead in the CU's queue to bank 0, so that a request that
        another CU sends later can reach the bank first once it is released."""
        for _ in range(self.rng.randint(0, most)):
            self.env.submit(cu, load(self.rng.choice(PAD_WARPS), self.lines.one(0), scope=Scope.DEVICE))


async def episodes(test, count, instance, prepare=None, hold=HOLD_CYCLES):
    """Run three instances of a directed case in parallel while bank 0 is congested, then release
    it after a random number of cycles and let everything drain. Instance n runs on CU n of a
    random order of CUs 0 to 2 and talks to the next one, and no CU queues more than the
    crossbar holds for bank 0."""
    env = test.env
    rng = test.rng
    for _ in range(count):
        order = rng.sample(range(3), 3)
        plans = []
        for index in range(3):
            plan = {"index": index, "cu": order[index], "partner": order[(index + 1) % 3]}
            plans.append(await prepare(plan) if prepare else plan)
        await test.congestion.start()
        tasks = [cocotb.start_soon(instance(plan)) for plan in plans]
        await env.cycles(rng.randint(*hold))
        test.congestion.release()
        for task in tasks:
            await task
        await env.drain()


# Design-review finding 3 and releases behind a congested bank


@cocotb.test()
async def test_dr03_fence_blocks_younger(dut):
    env = await setup(dut, 503, latency=40)
    test = Directed(env, 0xD3)
    rng = test.rng
    random_timing(env, pauses=0.05, gaps=0.1, latency=(20, 60))

    async def instance(plan):
        index, producer, consumer = plan["index"], plan["cu"], plan["partner"]
        data = [test.lines.word(0, rng) for _ in range(rng.choice((1, 2)))]
        flag = test.free_word()
        parked = test.free_word()
        values = {word: test.nonces.next() for word in data + [flag, parked]}
        warp = 2 * index
        shape = rng.choice(("fence", "two fences", "store-release between", "wg fence"))
        scope = rng.choice(SCOPES)

        # Stuck data stores, releases, flag
        test.pad(producer, 2 - len(data))
        stores = []
        for number, word in enumerate(data):
            stores.append(env.submit(producer, word_store(warp, word, values[word], rng.choice(SCOPES))))
            if shape == "two fences" or (shape == "store-release between" and number == 0):
                if shape == "store-release between":
                    stores.append(env.submit(producer, word_store(warp, parked, values[parked], scope, Sem.RELEASE)))
                else:
                    await answer(env.submit(producer, fence(warp, Sem.RELEASE, Scope.DEVICE)), "first fence")
        sem = Sem.ACQ_REL if shape == "wg fence" else Sem.RELEASE
        fence_scope = Scope.WG if shape == "wg fence" else rng.choice(SCOPES)
        release = env.submit(producer, fence(warp, sem, fence_scope))
        await answer(release, "release fence")
        released_at = test.responses.cycle(release)
        for issue in stores:
            acked = test.responses.cycle(issue)
            if acked is None or acked > released_at:
                test.fail(f"{shape}: release fence answered at cycle {released_at} before an older store")
        flag_store = env.submit(producer, word_store(warp, flag, values[flag], rng.choice(SCOPES)))

        # Acquire the flag, check the data
        how, acquire_scope = random_acquire(rng)
        if not await acquire_poll(env, rng, consumer, 2 * index + 1, flag, values[flag], how, acquire_scope,
                                  flag_store, test.responses):
            return
        for word in data + ([parked] if shape == "store-release between" else []):
            response = await answer(env.submit(consumer, word_load(2 * index + 1, word, rng.choice(SCOPES))),
                                    "data load")
            if word_value(response, word) != values[word]:
                test.fail(f"{shape}: flag {values[flag]:#x} seen but {word.line + word.offset:#x} "
                          f"read {word_value(response, word):#x}")
        test.seen[shape] += 1

    await episodes(test, EPISODES, instance)
    await env.finish()
    test.report("fence blocks younger")


async def release_behind_congested_bank(dut, seed, tag, count, full_queue):
    """A store-release waits behind older stores of its warp at bank 0 while younger stores
    of the warp go to other banks. With full_queue the warp sends as many one-beat stores to
    bank 0 as the crossbar queue of its tile and bank 0 holds, so that queue is full."""
    env = await setup(dut, seed, latency=40)
    test = Directed(env, tag)
    rng = test.rng
    random_timing(env, pauses=0.05, gaps=0.1, latency=(20, 60))

    async def instance(plan):
        index, producer, consumer = plan["index"], plan["cu"], plan["partner"]
        warp = rng.randrange(16)
        older = SOURCE_QUEUE_BEATS if full_queue else rng.choice((1, 2))
        data = [test.lines.word(0, rng) for _ in range(older)]
        flag = test.free_word()
        younger = [test.free_word() for _ in range(rng.randint(3, 8))]
        second = test.free_word()
        values = {word: test.nonces.next() for word in data + [flag, second] + younger}

        if not full_queue:
            test.pad(producer, 2 - len(data))
        for word in data:
            env.submit(producer, word_store(warp, word, values[word], rng.choice(SCOPES)))
        scope = rng.choice(SCOPES)
        flag_store = env.submit(producer, word_store(warp, flag, values[flag], scope, Sem.RELEASE))

        # Younger stores of the warp flow past the parked store-release
        passing = []
        for word in younger:
            await env.cycles(rng.randint(0, 12))
            passing.append(env.submit(producer, word_store(warp, word, values[word], rng.choice(SCOPES))))
        for issue in passing:
            await answer(issue, "younger store")
            if test.congestion.released is not None and test.responses.cycle(issue) >= test.congestion.released:
                test.fail(f"cu {producer} warp {warp}: a younger store waited for the parked store-release")
        if rng.random() < 0.5:
            env.submit(producer, word_store(warp, second, values[second], rng.choice(SCOPES), Sem.RELEASE))

        how, acquire_scope = random_acquire(rng)
        if not await acquire_poll(env, rng, consumer, 20 + index, flag, values[flag], how, acquire_scope,
                                  flag_store, test.responses):
            return
        for word in data:
            response = await answer(env.submit(consumer, word_load(20 + index, word, rng.choice(SCOPES))),
                                    "data load")
            if word_value(response, word) != values[word]:
                test.fail(f"flag {values[flag]:#x} seen but {word.line + word.offset:#x} "
                          f"read {word_value(response, word):#x}")
        test.seen[f"store-release {SCOPE_TAGS[scope]}"] += 1
        test.seen["younger stores passed"] += len(passing)

    await episodes(test, count, instance, hold=(300, 500))
    await env.finish()
    test.report("release behind a full " + ("source queue" if full_queue else "bank queue"))


@cocotb.test()
async def test_release_behind_full_bank_queue(dut):
    await release_behind_congested_bank(dut, 504, 0xD4, EPISODES, full_queue=False)


@cocotb.test()
async def test_release_behind_full_source_queue(dut):
    await release_behind_congested_bank(dut, 510, 0xDA, FULL_QUEUE_EPISODES, full_queue=True)


# Load buffering with the older load stuck in front of a congested bank


async def congested_lb(dut, seed, merged):
    env = await setup(dut, seed, latency=40)
    test = Directed(env, 0xD5 + merged)
    rng = test.rng
    random_timing(env, pauses=0.05, gaps=0.1, latency=(20, 60))

    async def prepare(plan):
        index, loader = plan["index"], plan["cu"]
        plan.update({"loader": loader, "acquirer": plan["partner"], "warp": 2 * index, "flag": test.free_word(),
                     "target": test.lines.word(0, rng), "shape": "plain"})
        if merged:
            # P is another line of bank 0 or the other sectors of the target's line. Another warp's
            # miss on P is either taken by bank 0 before the flood and waits for DRAM, or queued
            # just ahead of the target load.
            target = plan["target"]
            if rng.random() < 0.5:
                sector = rng.choice([number for number in range(4) if number != target.sector])
                other = Word(target.line, sector * SECTOR_BYTES)
                where = "same line"
            else:
                other = test.lines.word(0, rng)
                where = "other line"
            granted = rng.random() < 0.5
            plan.update({"other": other, "granted": granted,
                         "shape": f"P {'granted' if granted else 'queued'}, {where}"})
            if granted:
                env.hold_dram_reads(1)
                plan["other_load"] = env.submit(loader, word_load(2 * index + 1, other, Scope.WG))
                await env.cycles(30)
        return plan

    async def instance(plan):
        loader, acquirer, warp = plan["loader"], plan["acquirer"], plan["warp"]
        target, flag = plan["target"], plan["flag"]
        values = {target: test.nonces.next(), flag: test.nonces.next()}

        # The older load waits in the loader's queue to bank 0
        queued_other = merged and not plan["granted"]
        test.pad(loader, 1 if queued_other else 2)
        if queued_other:
            env.submit(loader, word_load(warp + 1, plan["other"], Scope.WG))
        older = env.submit(loader, word_load(warp, target, rng.choice((Scope.WG, Scope.DEVICE))))
        if merged:
            env.submit(loader, word_load(warp, plan["other"], Scope.WG))
        kind = rng.choice(("st.rel", "fence.rel", "fence.acq_rel"))
        scope = rng.choice(SCOPES)
        if kind == "st.rel":
            flag_store = env.submit(loader, word_store(warp, flag, values[flag], scope, Sem.RELEASE))
        else:
            sem = Sem.RELEASE if kind == "fence.rel" else Sem.ACQ_REL
            await answer(env.submit(loader, fence(warp, sem, scope)), "release fence")
            flag_store = env.submit(loader, word_store(warp, flag, values[flag], rng.choice(SCOPES)))

        # Acquire the flag, store the target
        how, acquire_scope = random_acquire(rng)
        if not await acquire_poll(env, rng, acquirer, 30 + warp, flag, values[flag], how, acquire_scope,
                                  flag_store, test.responses):
            return
        early = test.congestion.released is None
        env.submit(acquirer, word_store(30 + warp, target, values[target], rng.choice(SCOPES)))
        response = await answer(older, "older load")
        if word_value(response, target) == values[target]:
            test.fail(f"{plan['shape']}, {kind}.{SCOPE_TAGS[scope]}: older load of {target.line + target.offset:#x} "
                      "returned the store made after the flag was acquired")
        test.seen[f"{kind}.{SCOPE_TAGS[scope]}"] += 1
        test.seen[plan["shape"]] += 1
        test.seen["flag seen before the bank was released"] += early

    await episodes(test, EPISODES, instance, prepare=prepare)
    await env.finish()
    test.report("merged load buffering" if merged else "load buffering behind a congested bank")


@cocotb.test()
async def test_lb_congested_older_load(dut):
    await congested_lb(dut, 505, merged=False)


@cocotb.test()
async def test_lb_merged_load(dut):
    await congested_lb(dut, 506, merged=True)


# Workgroup release, workgroup acquire, device release, device acquire


@cocotb.test()
async def test_mp_wg_device_chain(dut):
    env = await setup(dut, 507, latency=40)
    test = Directed(env, 0xD7)
    rng = test.rng
    random_timing(env, pauses=0.05, gaps=0.1, latency=(20, 60))

    async def prepare(plan):
        index, consumer = plan["index"], plan["partner"]
        plan.update({"producer": plan["cu"], "consumer": consumer, "data": test.lines.word(0, rng),
                     "flag": test.free_word(), "relay": test.free_word()})

        # The consumer's L1 holds the old data
        await answer(env.submit(consumer, word_load(40 + index, plan["data"], Scope.WG)), "spoiler load")
        return plan

    async def instance(plan):
        producer, consumer, index = plan["producer"], plan["consumer"], plan["index"]
        data, flag, relay = plan["data"], plan["flag"], plan["relay"]
        values = {word: test.nonces.next() for word in (data, flag, relay)}
        first, second = 2 * index, 2 * index + 1

        # Warp A releases at workgroup scope
        test.pad(producer)
        env.submit(producer, word_store(first, data, values[data], rng.choice(SCOPES)))
        if rng.random() < 0.5:
            env.submit(producer, word_store(first, flag, values[flag], Scope.WG, Sem.RELEASE))
            shape = "st.rel.wg"
        else:
            await answer(env.submit(producer, fence(first, Sem.RELEASE, Scope.WG)), "workgroup release fence")
            env.submit(producer, word_store(first, flag, values[flag], rng.choice(SCOPES)))
            shape = "fence.rel.wg"

        # Warp B relays at device scope
        for _ in range(POLL_LIMIT):
            if rng.random() < 0.5:
                response = await answer(env.submit(producer, word_load(second, flag, Scope.WG, Sem.ACQUIRE)),
                                        "workgroup load-acquire")
            else:
                issue = env.submit(producer, word_load(second, flag, Scope.WG))
                await answer(env.submit(producer, fence(second, Sem.ACQUIRE, Scope.WG)), "workgroup fence")
                response = await answer(issue, "flag load")
            if word_value(response, flag) == values[flag]:
                break
            await env.cycles(rng.randint(1, 8))
        else:
            raise AssertionError(f"cu {producer} warp {second}: flag {values[flag]:#x} never seen")
        if rng.random() < 0.5:
            relay_store = env.submit(producer, word_store(second, relay, values[relay], Scope.DEVICE, Sem.RELEASE))
        else:
            await answer(env.submit(producer, fence(second, Sem.RELEASE, Scope.DEVICE)), "device release fence")
            relay_store = env.submit(producer, word_store(second, relay, values[relay], rng.choice(SCOPES)))

        # Another CU acquires the relay
        how, acquire_scope = random_acquire(rng)
        if not await acquire_poll(env, rng, consumer, 40 + index, relay, values[relay], how, acquire_scope,
                                  relay_store, test.responses):
            return
        response = await answer(env.submit(consumer, word_load(40 + index, data, rng.choice(SCOPES))), "data load")
        if word_value(response, data) != values[data]:
            test.fail(f"{shape}: relay {values[relay]:#x} acquired but {data.line + data.offset:#x} "
                      f"read {word_value(response, data):#x}")
        test.seen[shape] += 1

    await episodes(test, EPISODES, instance, prepare=prepare)
    await env.finish()
    test.report("workgroup and device release chain")


# Acquire fence with an older flag load stuck in front of a congested bank


@cocotb.test()
async def test_mp_acquire_fence_older_load(dut):
    env = await setup(dut, 508, latency=40)
    test = Directed(env, 0xD8)
    rng = test.rng
    random_timing(env, pauses=0.05, gaps=0.1, latency=(20, 60))

    async def prepare(plan):
        index, consumer = plan["index"], plan["cu"]
        plan.update({"consumer": consumer, "producer": plan["partner"], "flag": test.lines.word(0, rng),
                     "data": test.free_word()})
        await answer(env.submit(consumer, word_load(40 + index, plan["data"], Scope.WG)), "spoiler load")
        return plan

    async def instance(plan):
        consumer, producer, index = plan["consumer"], plan["producer"], plan["index"]
        flag, data = plan["flag"], plan["data"]
        values = {flag: test.nonces.next(), data: test.nonces.next()}
        warp = 2 * index
        scope = rng.choice(BYPASS_SCOPES)
        sem = rng.choice((Sem.ACQUIRE, Sem.ACQ_REL))

        # Queued flag load, acquire fence, data load
        test.pad(consumer)
        flag_load = env.submit(consumer, word_load(warp, flag, Scope.WG))
        start = env.cycle
        producing = cocotb.start_soon(produce(producer, warp + 1, flag, data, values, rng.randint(0, 60)))
        await answer(env.submit(consumer, fence(warp, sem, scope)), "acquire fence")
        data_load = env.submit(consumer, word_load(warp, data, Scope.WG))
        flag_seen = word_value(await answer(flag_load, "flag load"), flag) == values[flag]
        data_seen = word_value(await answer(data_load, "data load"), data) == values[data]
        await producing
        if flag_seen and not data_seen:
            kind = "fence.acq" if sem == Sem.ACQUIRE else "fence.acq_rel"
            test.fail(f"{kind}.{SCOPE_TAGS[scope]}: flag {values[flag]:#x} read before the fence, "
                      f"old data after it (issued at cycle {start})")
        test.seen[f"flag {int(flag_seen)} data {int(data_seen)}"] += 1

    async def produce(producer, warp, flag, data, values, delay):
        await env.cycles(delay)
        env.submit(producer, word_store(warp, data, values[data], rng.choice(SCOPES)))
        if rng.random() < 0.5:
            env.submit(producer, word_store(warp, flag, values[flag], rng.choice(SCOPES), Sem.RELEASE))
        else:
            await answer(env.submit(producer, fence(warp, Sem.RELEASE, rng.choice(SCOPES))), "release fence")
            env.submit(producer, word_store(warp, flag, values[flag], rng.choice(SCOPES)))

    await episodes(test, EPISODES, instance, prepare=prepare)
    await env.finish()
    test.report("acquire fence after a queued flag load")


# Acquire while a fill is in flight


async def stream_loads(env, rng, cu, lines, warps, stop, depth=2, issued=None, scopes=(Scope.WG, Scope.DEVICE)):
    """Keep the CU's response port busy with loads of resident lines from other warps: device
    loads that cross the crossbar and workgroup loads that hit the L1."""
    waiting = []
    while not stop.is_set():
        waiting = [issue for issue in waiting if issue.accept_cycle is None]
        while len(waiting) < depth:
            scope = rng.choice(scopes)
            waiting.append(env.submit(cu, load(rng.choice(warps), rng.choice(lines), scope=scope)))
            if issued is not None:
                issued.append(waiting[-1])
        await RisingEdge(env.dut.clk)


async def warm(env, lines, cus=range(N_CU), scope=Scope.DEVICE):
    issues = [env.submit(cu, load(index % 8 + 32, line, scope=scope))
              for index, line in enumerate(lines) for cu in cus]
    for issue in issues:
        await answer(issue, "warm-up load")


@cocotb.test()
async def test_acquire_during_fill(dut):
    env = await setup(dut, 509, latency=40)
    test = Directed(env, 0xD9)
    rng = test.rng
    random_timing(env, pauses=0.05, gaps=0.0, latency=(0, 80))
    resident = [line for bank in range(N_BANK) for line in test.lines.take(bank, 16)]
    await warm(env, resident)
    await warm(env, resident, scope=Scope.WG)

    async def instance(consumer, storer, index):
        first, second, acquirer = 3 * index, 3 * index + 1, 3 * index + 2
        data = test.lines.word(rng.randrange(N_BANK), rng)
        other = test.free_word()
        value = test.nonces.next()
        await warm(env, [data.line, other.line], cus=[storer])
        kind = rng.choice(("ld.acq same sector",) * 3 + ("fence", "ld.acq other line"))
        scope = rng.choice(BYPASS_SCOPES)

        # Two warps miss on the sector and share one fetch, while another CU stores to it
        waiters = [env.submit(consumer, word_load(first, data, Scope.WG))]
        if rng.random() < 0.7:
            waiters.append(env.submit(consumer, word_load(second, data, Scope.WG)))
        await env.cycles(rng.randint(2, 10))
        data_store = env.submit(storer, word_store(storer * 8, data, value, rng.choice(SCOPES)))

        # The acquire meets the fetch in flight
        if kind == "ld.acq same sector":
            while data_store.accept_cycle is None:
                await RisingEdge(dut.clk)
            await env.cycles(rng.randint(0, 3))
            acquire = env.submit(consumer, word_load(acquirer, data, scope, Sem.ACQUIRE))
        else:
            await answer(data_store, "data store")
            if kind == "fence":
                acquire = env.submit(consumer, fence(acquirer, rng.choice((Sem.ACQUIRE, Sem.ACQ_REL)), scope))
            else:
                acquire = env.submit(consumer, word_load(acquirer, other, scope, Sem.ACQUIRE))
        acquired = await answer(acquire, f"{kind} acquire")
        await env.cycles(rng.randint(0, 30))
        later = env.submit(consumer, word_load(acquirer, data, Scope.WG, sectors=rng.getrandbits(4)))
        later_value = word_value(await answer(later, "later load"), data)
        await answer(data_store, "data store")

        # The later load reads the L2 after the acquire answered, so it must see a store that
        # answered before that or that the load-acquire itself read
        stored_before = test.responses.cycle(data_store) < test.responses.cycle(acquire)
        acquired_new = kind == "ld.acq same sector" and word_value(acquired, data) == value
        if (stored_before or acquired_new) and later_value != value:
            test.fail(f"{kind}.{SCOPE_TAGS[scope]}: the store was seen or answered before the acquire, but a "
                      f"later workgroup load of {data.line + data.offset:#x} read {later_value:#x}")
        for waiter in waiters:
            response = await answer(waiter, "waiting load")
            in_flight = test.responses.cycle(waiter) > acquire.accept_cycle
            test.seen["fills in flight at the acquire"] += in_flight
            stale = in_flight and word_value(response, data) != value
            test.seen["old fills in flight at the acquire"] += stale
            test.seen[f"old fills in flight at the acquire, {kind}"] += stale
        test.seen[kind] += 1

    for _ in range(100):
        consumer = rng.randrange(N_CU)
        storer = rng.choice([cu for cu in range(N_CU) if cu != consumer])
        stop = Event()
        streaming = cocotb.start_soon(stream_loads(env, rng, consumer, resident, range(40, 48), stop))
        tasks = [cocotb.start_soon(instance(consumer, storer, index)) for index in range(12)]
        for task in tasks:
            await task
        stop.set()
        await streaming
        await env.drain()
    await env.finish()
    test.report("acquire while a fill is in flight")
    assert test.seen["old fills in flight at the acquire"] >= 50, "too few acquires met a fill of old data"


# Release fence latency


class FenceLatency:
    """Release fence completion after the last older store acknowledgment, per trial."""

    def __init__(self, test, targets):
        self.test = test
        self.targets = targets
        self.delays = Counter()
        self.excluded = 0
        self.idle = 0

    def granted_by(self, issue, cycle):
        """The load is known to have been taken by its bank by this cycle: it answered, or its
        line was read from DRAM (every trial load goes to a line no one else uses)."""
        answered = self.test.responses.cycle(issue)
        if answered is not None and answered <= cycle:
            return True
        return any(read["cycle"] <= cycle for read in self.test.env.monitor.reads_of(issue.req.line()))

    async def trial(self, cu, warp, loads):
        test = self.test
        env = test.env
        rng = test.rng
        older = []
        for _ in range(loads):
            word = test.lines.word(rng.randrange(N_BANK), rng)
            older.append(env.submit(cu, word_load(warp, word, rng.choice(SCOPES))))
        if older:
            await env.cycles(rng.randint(0, 40))
        stores = []
        for _ in range(rng.randint(1, 4)):
            word = Word(rng.choice(self.targets), rng.randrange(LINE_BYTES // WORD_BYTES) * WORD_BYTES)
            stores.append(env.submit(cu, word_store(warp, word, test.nonces.next(), rng.choice(SCOPES))))
        release = env.submit(cu, fence(warp, Sem.RELEASE, Scope.DEVICE))
        await answer(release, "release fence")
        for issue in stores + older:
            await answer(issue, "older access")

        done = test.responses.cycle(release)
        acked = max(test.responses.cycle(issue) for issue in stores)
        reference = max(acked, release.accept_cycle)
        if done < acked:
            test.fail(f"cu {cu} warp {warp}: release fence answered at cycle {done}, store at {acked}")
        elif not all(self.granted_by(issue, reference) for issue in older):
            # An older load still queued for its bank may hold the release
            self.excluded += 1
        else:
            self.idle += acked < release.accept_cycle
            self.delays[done - reference] += 1

    def report(self, name):
        log = self.test.env.dut._log
        counted = sum(self.delays.values())
        worst = max(self.delays) if self.delays else None
        verdict = "PASS" if worst is not None and worst <= FENCE_LATENCY_LIMIT else "MISS"
        log.info("%s: release fence completion after the later of its acceptance and its last older store "
                 "acknowledgment, worst %s cycles over %d trials (requirement at most %d cycles) %s", name, worst,
                 counted, FENCE_LATENCY_LIMIT, verdict)
        log.info("  cycles: %s", ", ".join(f"{delay}: {count}" for delay, count in sorted(self.delays.items())))
        log.info("  counted from the acceptance: %d with every store acknowledged before the fence was accepted",
                 self.idle)
        log.info("  not counted: %d with an older load not known to be taken by its bank by then", self.excluded)
        return counted, worst


async def fence_latency(dut, seed, name, latency, load_share, rounds, figure_label=None):
    env = await setup(dut, seed, latency=latency)
    test = Directed(env, 0xF0 + seed % 16)
    rng = test.rng
    env.set_axi_pauses(0.02)
    resident = [line for bank in range(N_BANK) for line in test.lines.take(bank, 16)]
    await warm(env, resident)
    await warm(env, resident, scope=Scope.WG)

    # Other warps keep every response port busy while the fences complete
    stop = Event()
    streams = [cocotb.start_soon(stream_loads(env, rng, cu, resident, range(40, 48), stop, depth=4))
               for cu in range(N_CU)]
    await env.cycles(50)
    busy_before = list(test.watch.busy)
    start = env.cycle

    figure = FenceLatency(test, [line for bank in range(N_BANK) for line in test.lines.take(bank, 16)])
    for _ in range(rounds):
        tasks = []
        for cu in range(N_CU):
            for warp in range(12):
                loads = rng.randint(1, 2) if rng.random() < load_share else 0
                tasks.append(cocotb.start_soon(figure.trial(cu, warp, loads)))
        for task in tasks:
            await task
    span = env.cycle - start
    busy = [100.0 * (after - before) / span for before, after in zip(busy_before, test.watch.busy)]
    stop.set()
    for stream in streams:
        await stream
    await env.finish()

    dut._log.info("%s: CU response ports busy %s%% of %d cycles", name, ", ".join(f"{value:.0f}" for value in busy),
                  span)
    counted, worst = figure.report(name)
    test.report(name)
    if figure_label is not None and worst is not None and counted >= MIN_COUNTED:
        record_figure(figure_label, worst, FENCE_LATENCY_LIMIT, "cycles", bound="at most")
    assert min(busy) >= STREAM_BUSY, f"{name}: response traffic did not stream on every port ({min(busy):.0f}% busy)"
    assert counted >= MIN_COUNTED, f"{name}: only {counted} trials could be counted"
    assert worst <= FENCE_LATENCY_LIMIT, (f"{name}: a device release fence answered {worst} cycles after its last "
                                          f"older store acknowledgment, the limit is {FENCE_LATENCY_LIMIT}")


@cocotb.test()
async def test_target_fence_latency(dut):
    await fence_latency(dut, 601, "fence latency", 60, load_share=0.3, rounds=80,
                        figure_label="Release fence latency after the last older store acknowledgment (worst)")


@cocotb.test()
async def test_dr04_fence_latency_with_pending_load(dut):
    await fence_latency(dut, 602, "fence latency with a pending load", 200, load_share=1.0, rounds=40)



# Release fences of several warps of one CU


class FenceLoops:
    """Release fences of several warps of every CU, each after one to three device stores of
    its own warp, while other warps keep the response ports busy with loads. Every release
    fence counts from the later of its acceptance and its last older acknowledgment."""

    REFERENCES = ("acknowledgment", "acceptance")

    def __init__(self, test, targets):
        self.test = test
        self.targets = targets
        self.trials = []
        self.delays = {reference: Counter() for reference in self.REFERENCES}
        self.ahead = Counter()
        self.unexplained = []
        self.repeated = []
        self.worst = None
        self.round_trip = None
        self.contended = 0

    async def warp_loop(self, cu, warp, stop, late_share):
        test = self.test
        env = test.env
        rng = test.rng
        while not stop.is_set():
            await env.cycles(rng.randint(*FENCE_IDLE))
            stores = []
            for _ in range(rng.randint(*FENCE_STORES)):
                word = Word(rng.choice(self.targets), rng.randrange(LINE_BYTES // WORD_BYTES) * WORD_BYTES)
                stores.append(env.submit(cu, word_store(warp, word, test.nonces.next(), Scope.DEVICE)))
            if rng.random() < late_share:
                await env.cycles(rng.randint(*LATE_FENCE_DELAY))
            release = env.submit(cu, fence(warp, Sem.RELEASE, Scope.DEVICE))
            await answer(release, "release fence")
            for issue in stores:
                await answer(issue, "older store")
            self.trials.append((cu, warp, release, stores))

    def evaluate(self):
        """Latency of every fence, and whether the answers of other warps that went out on the
        port while it waited explain it."""
        test = self.test
        answers = [[] for _ in range(N_CU)]
        for cu, warp, release, _ in self.trials:
            answers[cu].append((test.responses.cycle(release), warp))
        for cycles in answers:
            cycles.sort()
        for cu, warp, release, stores in self.trials:
            accepted = release.accept_cycle
            done = test.responses.cycle(release)
            acked = max(test.responses.cycle(issue) for issue in stores)
            trip = min(test.responses.cycle(issue) - issue.accept_cycle for issue in stores)
            self.round_trip = trip if self.round_trip is None else min(self.round_trip, trip)
            if done <= acked:
                test.fail(f"cu {cu} warp {warp}: release fence answered at cycle {done}, store at {acked}")
                continue
            reference = max(accepted, acked)
            latency = done - reference
            lead = max(FENCE_ACK_LEAD, accepted + FENCE_TAKE_LEAD - reference)
            window = answers[cu][bisect_left(answers[cu], (reference + lead + 1,)):bisect_left(answers[cu], (done,))]
            ahead = len(window)
            limit = fence_limit(lead, ahead)
            kind = "acknowledgment" if acked > accepted else "acceptance"
            self.delays[kind][latency] += 1
            self.ahead[ahead] += 1
            self.contended += ahead > 0
            trial = (latency, cu, warp, accepted, acked, done, ahead, limit)
            if latency > limit:
                self.unexplained.append(trial)
            if len({other for _, other in window}) < ahead:
                self.repeated.append(trial)
            if self.worst is None or latency > self.worst[0]:
                self.worst = trial

    def counted(self):
        return sum(sum(delays.values()) for delays in self.delays.values())

    def over(self, limit):
        return sum(count for delays in self.delays.values() for delay, count in delays.items() if delay > limit)

    def report(self, name):
        log = self.test.env.dut._log
        worst = self.worst[0] if self.worst else None
        verdict = "PASS" if worst is not None and worst <= FENCE_LATENCY_LIMIT else "MISS"
        log.info("%s: release fence answer after the later of its acceptance and its last older acknowledgment, "
                 "worst %s cycles over %d fences, %d above %d cycles (requirement at most %d cycles) %s, bound %d",
                 name, worst, self.counted(), self.over(FENCE_LATENCY_LIMIT), FENCE_LATENCY_LIMIT,
                 FENCE_LATENCY_LIMIT, verdict, FENCE_LATENCY_BOUND)
        for reference in self.REFERENCES:
            delays = self.delays[reference]
            log.info("  counted from the %s: %d fences, cycles %s", reference, sum(delays.values()),
                     ", ".join(f"{delay}: {count}" for delay, count in sorted(delays.items())) or "none")
        log.info("  answers of other warps ahead: %s",
                 ", ".join(f"{ahead}: {count}" for ahead, count in sorted(self.ahead.items())))
        log.info("  shortest store round trip %s cycles", self.round_trip)
        if self.worst:
            latency, cu, warp, accepted, acked, done, ahead, limit = self.worst
            log.info("  worst: %d cycles, cu %d warp %d, accepted at cycle %d, last older acknowledgment at %d, "
                     "answered at %d, %d answers of other warps ahead", latency, cu, warp, accepted, acked, done,
                     ahead)
        for latency, cu, warp, accepted, acked, done, ahead, limit in self.unexplained[:20]:
            log.info("  not explained: %d cycles (at most %d with %d answers ahead), cu %d warp %d, accepted at "
                     "cycle %d, acknowledgment at %d, answered at %d", latency, limit, ahead, cu, warp, accepted,
                     acked, done)
        return worst


def fence_limit(lead, ahead):
    """Latest answer of a release fence after its reference cycle when `ahead` answers of other
    warps go out on the port before it. The fence can be picked `lead` cycles after its
    reference. Every answer, its own included, takes a slot cycle, the slot gives way for a cycle
    after two answers in a row, and the CU sees an answer a cycle after its slot cycle."""
    answers = ahead + 1
    return lead + answers + (answers + 1) // 2


# Worst case of these warps: a fence accepted after its last older acknowledgment that waits
# for one answer of each other releasing warp of its CU (21 cycles)
FENCE_LATENCY_BOUND = fence_limit(FENCE_TAKE_LEAD, len(FENCE_WARPS) - 1)


@cocotb.test()
async def test_target_fence_latency_warps(dut):
    name = "fence latency, several warps"
    env = await setup(dut, 604, latency=40)
    test = Directed(env, 0xF4)
    rng = test.rng
    env.set_axi_pauses(0.02)
    resident = [line for bank in range(N_BANK) for line in test.lines.take(bank, 16)]
    await warm(env, resident)
    await warm(env, resident, scope=Scope.WG)
    targets = [line for bank in range(N_BANK) for line in test.lines.take(bank, 8)]
    await warm(env, targets)

    figure = FenceLoops(test, targets)
    busy_before = list(test.watch.busy)
    span = 0
    for cycles, late_share in FENCE_PHASES:
        stop = Event()
        streams = [cocotb.start_soon(stream_loads(env, rng, cu, resident, LOAD_WARPS, stop, depth=LOAD_DEPTH,
                                                  scopes=(Scope.DEVICE,)))
                   for cu in range(N_CU)]
        loops = [cocotb.start_soon(figure.warp_loop(cu, warp, stop, late_share))
                 for cu in range(N_CU) for warp in FENCE_WARPS]
        start = env.cycle
        await env.cycles(cycles)
        stop.set()
        for task in loops + streams:
            await task
        span += env.cycle - start
        await env.drain()
    busy = [100.0 * (after - before) / span for before, after in zip(busy_before, test.watch.busy)]
    await env.finish()

    figure.evaluate()
    dut._log.info("%s: CU response ports busy %s%% of %d cycles", name, ", ".join(f"{value:.0f}" for value in busy),
                  span)
    worst = figure.report(name)
    test.report(name)
    if worst is not None and figure.counted() >= MIN_COUNTED:
        record_figure("Release fence latency, several warps of one CU (worst)", worst, FENCE_LATENCY_LIMIT,
                      "cycles", bound="at most")
    assert figure.counted() >= MIN_COUNTED, f"{name}: only {figure.counted()} fences could be counted"
    assert min(busy) >= STREAM_BUSY, f"{name}: response traffic did not stream on every port ({min(busy):.0f}% busy)"
    assert figure.contended >= MIN_CONTENDED, (
        f"{name}: only {figure.contended} fences saw an answer of another warp go out ahead of them")
    # The bound counts one answer of each other releasing warp, because a warp needs a store's round
    # trip before its next fence
    assert not figure.repeated, (
        f"{name}: {len(figure.repeated)} release fences saw two answers of one warp go out ahead of them, "
        f"the first {figure.repeated[0]}")
    assert not figure.unexplained, (
        f"{name}: {len(figure.unexplained)} release fences waited longer than the answers ahead of them explain, "
        f"the first {figure.unexplained[0]} as (cycles, cu, warp, accepted, acknowledged, answered, answers "
        f"ahead, limit)")
    latency, cu, warp, accepted, acked, done, ahead, _ = figure.worst
    where = (f"cu {cu} warp {warp}, accepted at cycle {accepted}, last older acknowledgment at cycle {acked}, "
             f"answered at cycle {done}, {ahead} answers of other warps ahead")
    assert latency <= FENCE_LATENCY_BOUND, (
        f"release fence latency above its bound: worst {latency} cycles, bound {FENCE_LATENCY_BOUND} ({where})")
    # The known-failure list matches the start of this message and bounds its figure
    assert latency <= FENCE_LATENCY_LIMIT, (
        f"release fence latency target missed: worst {latency} cycles, target {FENCE_LATENCY_LIMIT}, "
        f"{figure.over(FENCE_LATENCY_LIMIT)} of {figure.counted()} fences above it ({where})")
