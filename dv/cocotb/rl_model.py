"""Transaction-level model of the Rillet-L2 scoped memory model."""

from bisect import bisect_left
from collections import deque
from operator import attrgetter

import softfloatpy as sf

from rl_types import LINE_BYTES, N_CU, N_WARP, SECTOR_BYTES, Aop, Op, Scope, Sem

N_SECTOR = LINE_BYTES // SECTOR_BYTES

# Writer index of the host in a sector's history
HOST = N_CU
SECTOR_MASK = (1 << SECTOR_BYTES) - 1

# Byte lanes of one sector as a 256-bit integer, 0xFF per selected byte
FULL_LANES = (1 << (8 * SECTOR_BYTES)) - 1
LOW7 = int.from_bytes(b"\x7f" * SECTOR_BYTES, "little")
HIGH1 = int.from_bytes(b"\x80" * SECTOR_BYTES, "little")
_OCTET_LANES = [sum(0xFF << (8 * bit) for bit in range(8) if octet >> bit & 1) for octet in range(256)]

# Prune a sector's history after this many new writes
PRUNE_EVERY = 32

# A read that has more writes of other CUs than this above its bound uses a region summary
REGION_SCAN = 48

_ACCEPT = attrgetter("accept")

# Host bound of a warp that has no system-scope acquire: no host write must be seen
NO_HOST_BOUND = -1


def lanes_of(byte_mask):
    """Lane form of a 32-bit byte mask."""
    out = 0
    for octet in range(SECTOR_BYTES // 8):
        out |= _OCTET_LANES[byte_mask >> (8 * octet) & 0xFF] << (64 * octet)
    return out


def equal_lanes(left, right):
    """Lanes in which two 256-bit sector values hold the same byte."""
    diff = left ^ right
    nonzero = (((diff & LOW7) + LOW7) | diff) & HIGH1
    return FULL_LANES ^ ((nonzero >> 7) * 0xFF)


def first_lane(lanes):
    return ((lanes & -lanes).bit_length() - 1) // 8


def sector_bytes_mask(sectors):
    mask = 0
    for sector in range(N_SECTOR):
        if sectors >> sector & 1:
            mask |= SECTOR_MASK << (SECTOR_BYTES * sector)
    return mask


def atomic_word(req):
    """Byte offset in the line and size of an atomic's word."""
    offset = (req.be & -req.be).bit_length() - 1
    return offset, 8 if req.asize else 4


def malformed(req):
    """Reason a request is malformed, or None."""
    if req.op not in (Op.LOAD, Op.STORE, Op.ATOMIC, Op.FENCE):
        return "reserved opcode"
    if req.warp >= N_WARP:
        return "warp out of range"
    if req.scope not in (Scope.WG, Scope.DEVICE, Scope.SYSTEM):
        return "reserved scope"
    if req.op == Op.FENCE:
        return "relaxed fence" if req.sem == Sem.RELAXED else None
    sectors = req.sectors & 0xF
    if not sectors:
        return "empty sector mask"
    if req.op == Op.LOAD:
        return "release load" if req.sem in (Sem.RELEASE, Sem.ACQ_REL) else None
    if req.op == Op.STORE:
        if req.sem in (Sem.ACQUIRE, Sem.ACQ_REL):
            return "acquire store"
        if req.be & ~sector_bytes_mask(sectors):
            return "byte mask outside sectors"
        return None

    # Atomic
    if req.aop > Aop.FADD16X2:
        return "reserved atomic operation"
    if req.aop in (Aop.FADD32, Aop.FADD16X2) and req.asize:
        return "64-bit FP add"
    if sectors & (sectors - 1):
        return "atomic over several sectors"
    if not req.be:
        return "atomic without bytes"
    offset, size = atomic_word(req)
    if offset % size or req.be != ((1 << size) - 1) << offset:
        return "atomic not one aligned word"
    if not sectors >> (offset // SECTOR_BYTES) & 1:
        return "atomic word outside its sector"
    return None


def is_acquire(req):
    return req.op in (Op.LOAD, Op.ATOMIC, Op.FENCE) and req.sem in (Sem.ACQUIRE, Sem.ACQ_REL)


def is_release(req):
    return req.op in (Op.STORE, Op.ATOMIC, Op.FENCE) and req.sem in (Sem.RELEASE, Sem.ACQ_REL)


def _to_signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def _fadd32(left, right):
    result = sf.f32_add(sf.Float32.from_bytes(left.to_bytes(4, "big")),
                        sf.Float32.from_bytes(right.to_bytes(4, "big")))
    return int.from_bytes(result.to_bytes(), "big")


def _fadd16(left, right):
    result = sf.f16_add(sf.Float16.from_bytes(left.to_bytes(2, "big")),
                        sf.Float16.from_bytes(right.to_bytes(2, "big")))
    return int.from_bytes(result.to_bytes(), "big")


def atomic_result(aop, size, old, operand, compare=0):
    """New value of an atomic word."""
    bits = 8 * size
    mask = (1 << bits) - 1
    if aop == Aop.ADD:
        return (old + operand) & mask
    if aop in (Aop.SMIN, Aop.SMAX):
        pick = min if aop == Aop.SMIN else max
        return pick(_to_signed(old, bits), _to_signed(operand, bits)) & mask
    if aop == Aop.UMIN:
        return min(old, operand)
    if aop == Aop.UMAX:
        return max(old, operand)
    if aop == Aop.AND:
        return old & operand
    if aop == Aop.OR:
        return old | operand
    if aop == Aop.XOR:
        return old ^ operand
    if aop == Aop.XCHG:
        return operand
    if aop == Aop.CAS:
        return operand if old == compare else old

    # SoftFloat keeps its rounding mode in global state
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    if aop == Aop.FADD32:
        return _fadd32(old, operand)
    if aop == Aop.FADD16X2:
        low = _fadd16(old & 0xFFFF, operand & 0xFFFF)
        high = _fadd16(old >> 16, operand >> 16)
        return high << 16 | low
    raise ValueError(f"no result for atomic operation {aop}")


class Write:
    """A store or atomic that changes memory, with its per-sector entries."""

    __slots__ = ("uid", "cu", "warp", "accept", "respond", "release", "older", "entries", "label", "dropped")

    def __init__(self, uid, cu, warp, accept, release, label):
        self.uid = uid
        self.cu = cu
        self.warp = warp
        self.accept = accept
        self.respond = None
        self.release = release
        self.older = ()
        self.entries = {}
        self.label = label
        self.dropped = False


class Entry:
    """The bytes one write puts into one sector. data is None until an atomic responds."""

    __slots__ = ("accept", "lanes", "data", "write")

    def __init__(self, accept, lanes, data, write):
        self.accept = accept
        self.lanes = lanes
        self.data = data
        self.write = write


class SectorLog:
    """History of one 32-byte sector, one list of entries per CU in acceptance order."""

    __slots__ = ("base", "init", "by_cu", "unanswered", "appends", "pruned_at", "releases", "torn4", "torn8",
                 "atom4", "atom8", "stored4")

    def __init__(self, base, init):
        self.base = base
        self.init = init
        self.by_cu = {}
        self.unanswered = {}
        self.appends = 0
        self.pruned_at = None
        self.releases = 0
        self.torn4 = 0
        self.torn8 = 0
        self.atom4 = 0
        self.atom8 = 0
        self.stored4 = 0


class Access:
    """Model state of one accepted request that the model has to follow."""

    __slots__ = ("uid", "cu", "warp", "req", "accept", "bounds", "floor", "host_bound", "write", "older",
                 "sources", "old", "result", "word", "waiting", "respond", "dropped", "chain_sources",
                 "chain_source")

    def __init__(self, uid, cu, req, accept):
        self.uid = uid
        self.cu = cu
        self.warp = req.warp
        self.req = req
        self.accept = accept
        self.bounds = {}
        self.floor = frozenset()
        self.host_bound = NO_HOST_BOUND
        self.write = None
        self.older = ()
        self.sources = []
        self.old = None
        self.result = None
        self.word = None
        self.waiting = 0
        self.respond = None
        self.dropped = False
        self.chain_sources = ()
        self.chain_source = None


class _Scan:
    """Candidate writes of one read of one sector."""

    __slots__ = ("log", "cands", "groups", "latest", "init_ok", "shared", "release_hits", "unknown", "hits",
                 "init_hit")

    def __init__(self, log, cands, groups, init_ok):
        self.log = log
        self.cands = cands
        self.groups = groups
        self.latest = max((accept for _, accept in groups), default=-1)
        self.init_ok = init_ok
        self.shared = 0
        self.release_hits = []
        self.unknown = []
        self.hits = []
        self.init_hit = 0

    def usable(self, entry, lanes):
        """Lanes where no must-see write known to follow this one covers the byte."""
        respond = entry.write.respond
        if respond is None or respond >= self.latest:
            return lanes
        for group_lanes, accept in self.groups:
            if accept > respond:
                lanes &= ~group_lanes
        return lanes

    def match(self, observed, want):
        """Lanes explained by a known value, and lanes that wait for an atomic. Lanes that more
        than one candidate can explain are kept in shared."""
        matched = 0
        pending = 0
        either = 0
        shared = 0
        for entry, lanes in self.cands:
            lanes = self.usable(entry, lanes)
            if not lanes:
                continue
            if entry.data is None:
                hit = lanes
                pending |= lanes
                self.unknown.append((entry, lanes))
            else:
                hit = lanes & equal_lanes(observed, entry.data)
                if not hit:
                    continue
                matched |= hit
                self.hits.append((entry, hit))
                if entry.write.release:
                    self.release_hits.append((entry, hit))
            shared |= either & hit
            either |= hit
        if self.init_ok:
            hit = self.init_ok & equal_lanes(observed, self.log.init)
            matched |= hit
            shared |= either & hit
            self.init_hit = hit
        self.shared = shared
        return matched & want, pending & want

    def allowed(self, lane):
        """Allowed values of one byte, None standing for an atomic not yet answered."""
        bit = 0xFF << (8 * lane)
        values = set()
        if self.init_ok & bit:
            values.add(self.log.init >> (8 * lane) & 0xFF)
        for entry, lanes in self.cands:
            if self.usable(entry, lanes) & bit:
                values.add(None if entry.data is None else entry.data >> (8 * lane) & 0xFF)
        return values


class _Region:
    """Byte values that other CUs wrote to a sector from one read bound on. Every such write
    is a candidate of a read with that bound, so a long stale history is summed up once."""

    __slots__ = ("bound", "upto", "seen", "pending")

    def __init__(self, bound):
        self.bound = bound
        self.upto = bound
        self.seen = [0] * SECTOR_BYTES
        self.pending = []

    def extend(self, log, cu, limit):
        for writer, entries in log.by_cu.items():
            if writer == cu:
                continue
            start = bisect_left(entries, self.upto, key=_ACCEPT)
            stop = bisect_left(entries, limit, key=_ACCEPT)
            for index in range(start, stop):
                entry = entries[index]
                if entry.data is None:
                    self.pending.append(entry)
                else:
                    self._fold(entry)
        self.upto = limit

    def _fold(self, entry):
        seen = self.seen
        lanes = entry.lanes
        data = entry.data
        for lane in range(SECTOR_BYTES):
            if lanes >> (8 * lane) & 1:
                seen[lane] |= 1 << (data >> (8 * lane) & 0xFF)

    def match(self, observed, want, unknown):
        waiting = []
        pending = 0
        for entry in self.pending:
            if entry.write.dropped:
                continue
            if entry.data is None:
                waiting.append(entry)
                pending |= entry.lanes
                unknown.append((entry, entry.lanes))
            else:
                self._fold(entry)
        self.pending = waiting
        matched = 0
        seen = self.seen
        for lane in range(SECTOR_BYTES):
            if want >> (8 * lane) & 1 and seen[lane] >> (observed >> (8 * lane) & 0xFF) & 1:
                matched |= 0xFF << (8 * lane)
        return matched & want, pending & want


class _Deferred:
    """A read that waits for atomics whose results it may have returned."""

    __slots__ = ("access", "base", "cycle", "observed", "want", "what", "count")

    def __init__(self, access, base, cycle, observed, want, what, count):
        self.access = access
        self.base = base
        self.cycle = cycle
        self.observed = observed
        self.want = want
        self.what = what
        self.count = count


class _Chain:
    """Atomics to one naturally aligned word, for the single-chain check."""

    __slots__ = ("owner", "atomics", "accepted", "init")

    def __init__(self):
        self.owner = {}
        self.atomics = []
        self.accepted = 0
        self.init = object()


class ModelError(AssertionError):
    pass


class MemoryModel:
    """Allowed values of loads and atomics under the memory-ordering rules, per byte."""

    def __init__(self, read_initial):
        self.now = 0
        self._uid = 0
        self.counts = {"bytes_checked": 0, "loads_checked": 0, "atomics_checked": 0, "deferred": 0,
                       "pruned": 0, "chain_words": 0, "release_reads": 0, "dropped_checks": 0,
                       "host_writes": 0, "host_bytes_checked": 0, "host_bytes_unknown": 0}
        self.reset(0, read_initial)

    # Epochs

    def reset(self, cycle, read_memory):
        """Start a new epoch: the memory is what read_memory returns from now on."""
        self.read_memory = read_memory
        self.epoch = cycle
        self.now = max(self.now, cycle)
        self.logs = {}
        self.refresh = {}
        self.acquired = [[] for _ in range(N_CU)]
        self.floors = {}
        self.host_bounds = {}
        self.pending_writes = {}
        self.readers = {}
        self.waiters = {}
        self.obligations = []
        self.chains = {}
        self.regions = {}

    def tick(self, cycle):
        if cycle <= self.now:
            return
        self.now = cycle
        if self.obligations:
            self._settle_obligations(cycle)

    def _next_uid(self):
        self._uid += 1
        return self._uid

    def _log(self, base):
        log = self.logs.get(base)
        if log is None:
            data = bytes(self.read_memory(base + offset) & 0xFF for offset in range(SECTOR_BYTES))
            log = SectorLog(base, int.from_bytes(data, "little"))
            self.logs[base] = log
        return log

    # Refresh points

    def _bound(self, cu, base, accept):
        """Last refresh point of a sector in a CU's L1 before a workgroup load accepted now."""
        bound = self.refresh.get((cu, base), self.epoch)
        acquired = self.acquired[cu]
        index = bisect_left(acquired, accept)
        if index:
            bound = max(bound, acquired[index - 1])
        return bound

    def _horizon(self, base):
        """Oldest read bound that any present or future read of a sector can have."""
        horizon = self.now
        for cu in range(N_CU):
            horizon = min(horizon, self._bound(cu, base, self.now + 1))
        for bound in self.readers.values():
            horizon = min(horizon, bound)
        return horizon

    # Acceptance

    def accept(self, cu, cycle, req):
        """Enter a well-formed request that is expected to succeed."""
        self.tick(cycle)
        access = Access(self._next_uid(), cu, req, cycle)
        line = req.line()
        op = req.op

        if op == Op.FENCE:
            if is_release(req):
                access.older = tuple(self.pending_writes.get((cu, req.warp), {}).values())
            return access

        if op == Op.LOAD:
            bypass = req.scope != Scope.WG
            access.floor = self.floors.get((cu, req.warp), frozenset())
            access.host_bound = self.host_bounds.get((cu, req.warp), NO_HOST_BOUND)
            for sector in range(N_SECTOR):
                if req.sectors >> sector & 1:
                    base = line + SECTOR_BYTES * sector
                    self._log(base)
                    if bypass:
                        access.bounds[base] = cycle
                        self.refresh[(cu, base)] = cycle
                    else:
                        access.bounds[base] = self._bound(cu, base, cycle)
            self.readers[access.uid] = min(access.bounds.values())
            return access

        write = Write(access.uid, cu, req.warp, cycle, is_release(req), f"cu {cu} warp {req.warp} tag {req.tag}")
        access.write = write
        warp_writes = self.pending_writes.setdefault((cu, req.warp), {})
        if write.release:
            write.older = tuple(warp_writes.values())
        warp_writes[write.uid] = write

        if op == Op.STORE:
            for sector in range(N_SECTOR):
                byte_mask = req.be >> (SECTOR_BYTES * sector) & SECTOR_MASK
                if not req.sectors >> sector & 1 or not byte_mask:
                    continue
                base = line + SECTOR_BYTES * sector
                chunk = req.data[SECTOR_BYTES * sector:SECTOR_BYTES * (sector + 1)]
                lanes = lanes_of(byte_mask)
                self._add_entry(base, write, lanes, int.from_bytes(chunk, "little") & lanes)
                self._mark_store(self.logs[base], byte_mask)
                self.refresh[(cu, base)] = cycle
            return access

        # Atomic: it reads as a bypass load and writes its word when it answers
        offset, size = atomic_word(req)
        base = line + offset // SECTOR_BYTES * SECTOR_BYTES
        lane_offset = offset % SECTOR_BYTES
        access.word = (base, lane_offset, size)
        access.floor = self.floors.get((cu, req.warp), frozenset())
        access.host_bound = self.host_bounds.get((cu, req.warp), NO_HOST_BOUND)
        access.bounds[base] = cycle
        self._add_entry(base, write, lanes_of(((1 << size) - 1) << lane_offset), None)
        log = self.logs[base]
        if size == 4:
            log.atom4 |= 1 << (lane_offset // 4)
            log.torn8 |= 1 << (lane_offset // 8)
        else:
            log.atom8 |= 1 << (lane_offset // 8)
        self.refresh[(cu, base)] = cycle
        self.readers[access.uid] = cycle
        chain = self.chains.get((base + lane_offset, size))
        if chain is None:
            chain = self.chains[(base + lane_offset, size)] = _Chain()
            self.counts["chain_words"] += 1
        chain.accepted += 1
        return access

    def _add_entry(self, base, write, lanes, data):
        log = self._log(base)
        entry = Entry(write.accept, lanes, data, write)
        write.entries[base] = entry
        log.by_cu.setdefault(write.cu, []).append(entry)
        if write.release:
            log.releases += 1
        if data is None:
            log.unanswered[write.uid] = entry
        log.appends += 1
        if log.appends >= PRUNE_EVERY:
            log.appends = 0
            self._prune(log)

    @staticmethod
    def _mark_store(log, byte_mask):
        for group in range(SECTOR_BYTES // 4):
            nibble = byte_mask >> (4 * group) & 0xF
            if nibble:
                log.stored4 |= 1 << group
                if nibble != 0xF:
                    log.torn4 |= 1 << group
        for group in range(SECTOR_BYTES // 8):
            octet = byte_mask >> (8 * group) & 0xFF
            if octet and octet != 0xFF:
                log.torn8 |= 1 << group

    # Candidates

    def _scan(self, log, cu, accept, bound, limit, floor, want, warp=None, held=False,
              host_bound=NO_HOST_BOUND):
        """Candidate writes of a read of the sector by CU cu (warp warp), accepted at accept,
        whose must-see bound is bound, for data presented at cycle limit. A held reader is a
        release atomic, which the tile can hold while other warps' writes pass it. A CU reader
        must see the host writes that completed before host_bound, and cu HOST reads host memory."""
        cands = []
        groups = []
        for writer, entries in log.by_cu.items():
            if not entries:
                continue
            own = writer == cu
            seen_before = bound
            if writer == HOST and not own:
                seen_before = host_bound
            top = bisect_left(entries, limit if (held or not own) else accept, key=_ACCEPT)
            open_lanes = want
            warp_lanes = {}
            for index in range(top - 1, -1, -1):
                entry = entries[index]
                write = entry.write
                respond = write.respond
                must_see = (respond is not None and respond < seen_before) or write.uid in floor
                if own and held and entry.accept >= accept:
                    # Writes of other warps can pass a held reader, so they are candidates
                    # that it must see only when seen or in its floor
                    if write.warp == warp:
                        continue
                    lanes = entry.lanes & open_lanes
                elif write.release:
                    # Other warps of a CU can pass a release write that its tile still
                    # holds, so only the same warp's younger writes are known to follow
                    # it, and only its own warp must see it before it responds
                    lanes = entry.lanes & want & ~warp_lanes.get(write.warp, 0)
                    must_see = must_see or (own and write.warp == warp)
                else:
                    lanes = entry.lanes & open_lanes
                    must_see = must_see or own

                # A must-see write hides its warp's older release writes in all its lanes,
                # also where a younger must-see write already hides it
                if must_see:
                    warp_lanes[write.warp] = warp_lanes.get(write.warp, 0) | entry.lanes
                    open_lanes &= ~entry.lanes
                if not lanes:
                    continue
                cands.append((entry, lanes))
                if must_see:
                    groups.append((lanes, entry.accept))
                    if not open_lanes and not log.releases:
                        break
        covered = 0
        for lanes, _ in groups:
            covered |= lanes
        return _Scan(log, cands, groups, want & ~covered)

    def _scan_read(self, access, log, bound, limit, want):
        held = access.write is not None and access.write.release
        return self._scan(log, access.cu, access.accept, bound, limit, access.floor, want, access.warp, held,
                          access.host_bound)

    def _prune(self, log):
        """Drop writes that no present or future read can return any more."""
        horizon = self._horizon(log.base)
        if log.pruned_at is not None and horizon <= log.pruned_at:
            return
        log.pruned_at = horizon
        scan = self._scan(log, None, horizon, horizon, horizon, frozenset(), FULL_LANES)
        keep = set()
        for entry, lanes in scan.cands:
            if scan.usable(entry, lanes):
                keep.add(id(entry))
        for writer, entries in log.by_cu.items():
            kept = [entry for entry in entries if id(entry) in keep or entry.accept >= horizon]
            self.counts["pruned"] += len(entries) - len(kept)
            log.by_cu[writer] = kept

    # Reads

    def check_load(self, access, cycle, line_data, what):
        """Check every requested sector of a load when its last beat arrives."""
        self.tick(cycle)
        req = access.req
        for sector in range(N_SECTOR):
            if req.sectors >> sector & 1:
                base = req.line() + SECTOR_BYTES * sector
                chunk = line_data[SECTOR_BYTES * sector:SECTOR_BYTES * (sector + 1)]
                self._check_read(access, base, cycle, int.from_bytes(chunk, "little"), FULL_LANES, what)

    def _region(self, log, access, bound, cycle):
        """Region summary for a load whose bound lies far back, or None."""
        if access.req.op != Op.LOAD or log.releases or access.floor:
            return None
        count = 0
        for writer, entries in log.by_cu.items():
            if writer != access.cu and entries:
                count += len(entries) - bisect_left(entries, bound, key=_ACCEPT)
        if count <= REGION_SCAN:
            return None
        key = (access.cu, log.base)
        region = self.regions.get(key)
        if region is None or region.bound != bound:
            region = self.regions[key] = _Region(bound)
        elif region.upto > cycle:
            return None
        region.extend(log, access.cu, cycle)
        return region

    def _check_read(self, access, base, cycle, observed, want, what, whole=False):
        """Check a read of one sector. A read that may have returned an atomic result not yet
        known waits for it. With whole set it waits for every unknown candidate, so that the
        full candidate list is known."""
        log = self._log(base)
        bound = access.bounds[base]
        region = self._region(log, access, bound, cycle)
        if whole and self._wait_for_unanswered(access, log, cycle, observed, want, what):
            return None
        if region is None:
            scan = self._scan_read(access, log, bound, cycle, want)
            matched, pending = scan.match(observed, want)
        else:
            scan = self._scan_read(access, log, bound, bound, want)
            matched, pending = scan.match(observed, want)
            more, waiting = region.match(observed, want, scan.unknown)
            matched |= more
            pending |= waiting
        bad = want & ~matched
        if bad & ~pending:
            if region is not None:
                scan = self._scan_read(access, log, bound, cycle, want)
            raise ModelError(_mismatch(scan, base, first_lane(bad & ~pending), observed, cycle, what))
        wait_lanes = pending if whole else bad
        if wait_lanes:
            writes = {id(entry.write): entry.write for entry, lanes in scan.unknown if lanes & wait_lanes}
            self._park(access, base, cycle, observed, want, what, writes.values())
            return None
        self.counts["bytes_checked"] += bin(want).count("1") // 8
        self._release_sources(access, scan, want, cycle, what)
        return scan

    def _wait_for_unanswered(self, access, log, cycle, observed, want, what):
        """Park a read on every unanswered atomic of the sector that it may have read. Waiting
        for one that is not a candidate after all only delays the check."""
        writes = []
        for entry in log.unanswered.values():
            write = entry.write
            if write is access.write or not entry.lanes & want:
                continue
            if entry.accept < (access.accept if write.cu == access.cu else cycle):
                writes.append(write)
        if not writes:
            return False
        self._park(access, log.base, cycle, observed, want, what, writes)
        return True

    def _park(self, access, base, cycle, observed, want, what, writes):
        writes = list(writes)
        item = _Deferred(access, base, cycle, observed, want, what, len(writes))
        access.waiting += 1
        self.counts["deferred"] += 1
        for write in writes:
            self.waiters.setdefault(write.uid, []).append(item)

    def _release_sources(self, access, scan, want, cycle, what):
        """A read that can only have come from a release write orders the writes before it."""
        for entry, hit in scan.release_hits:
            if hit & want & ~scan.shared:
                self.counts["release_reads"] += 1
                access.sources.append(entry.write)
                for older in entry.write.older:
                    self.obligations.append((cycle, older, f"{what} read release {entry.write.label}"))

    def _settle_obligations(self, cycle):
        left = []
        for deadline, write, what in self.obligations:
            if write.respond is not None:
                if write.respond > deadline:
                    raise ModelError(f"{what}: older write {write.label} answered at cycle {write.respond}, "
                                     f"after cycle {deadline}")
            elif cycle > deadline:
                raise ModelError(f"{what}: older write {write.label} still unanswered after cycle {deadline}")
            else:
                left.append((deadline, write, what))
        self.obligations = left

    # Host memory

    def host_write(self, cycle, addr, data, what="host write"):
        """The host wrote bytes of its memory directly. Call it before the memory changes, so that
        a sector seen for the first time keeps its old value as the initial one."""
        self.tick(cycle)
        write = Write(self._next_uid(), HOST, -1, cycle, False, f"{what} at cycle {cycle}")
        write.respond = cycle
        self.counts["host_writes"] += 1
        for base, byte_mask, chunk in _sector_pieces(addr, data):
            self._log(base)
            lanes = lanes_of(byte_mask)
            self._add_entry(base, write, lanes, chunk & lanes)
            self._mark_store(self.logs[base], byte_mask)
        return write

    def check_host_read(self, cycle, addr, data, what="host read"):
        """Check bytes the host read from its memory. Host memory holds every window store or
        atomic that has been acknowledged, and every host write."""
        self.tick(cycle)
        limit = cycle + 1
        for base, byte_mask, observed in _sector_pieces(addr, data):
            want = lanes_of(byte_mask)
            scan = self._scan(self._log(base), HOST, limit, limit, limit, frozenset(), want)
            matched, pending = scan.match(observed, want)
            bad = want & ~matched & ~pending
            if bad:
                raise ModelError(_mismatch(scan, base, first_lane(bad), observed, cycle, what))

            # A lane that only an unanswered atomic explains is not checked
            unknown = bin(want & ~matched).count("1") // 8
            self.counts["host_bytes_unknown"] += unknown
            self.counts["host_bytes_checked"] += bin(want).count("1") // 8 - unknown

    # Atomics

    def check_atomic(self, access, cycle, half_data, what):
        """Take an atomic's old value from its beat, fix its result and check the old value."""
        self.tick(cycle)
        req = access.req
        base, lane_offset, size = access.word
        line_offset = base - req.line() + lane_offset
        beat_offset = line_offset % 64
        old = int.from_bytes(half_data[beat_offset:beat_offset + size], "little")
        operand = int.from_bytes(req.data[line_offset:line_offset + size], "little")
        compare_offset = line_offset ^ SECTOR_BYTES
        compare = int.from_bytes(req.data[compare_offset:compare_offset + size], "little")
        access.old = old
        access.result = atomic_result(req.aop, size, old, operand, compare)
        access.write.entries[base].data = access.result << (8 * lane_offset)
        self.logs[base].unanswered.pop(access.write.uid, None)

        self._check_atomic_read(access, cycle, old << (8 * lane_offset), what)
        self._wake(access.write)
        return old, access.result

    def _check_atomic_read(self, access, cycle, observed, what):
        base, lane_offset, size = access.word
        want = lanes_of(((1 << size) - 1) << lane_offset)
        scan = self._check_read(access, base, cycle, observed, want, what, whole=True)
        if scan is not None:
            self.counts["atomics_checked"] += 1
            self._chain_step(access, scan, observed, want, what)
        return scan

    def _chain_key(self, access):
        base, lane_offset, size = access.word
        return base + lane_offset, size

    def _mixed(self, access):
        """A word also written in part, or by an atomic of the other size, has no single chain."""
        base, lane_offset, size = access.word
        log = self.logs[base]
        if size == 4:
            return bool(log.torn4 >> (lane_offset // 4) & 1 or log.atom8 >> (lane_offset // 8) & 1)
        return bool(log.torn8 >> (lane_offset // 8) & 1 or log.atom4 >> (lane_offset // 4) & 3)

    def _chain_step(self, access, scan, observed, want, what):
        """Match the atomic to one write whose whole word it read, each write used once."""
        if self._mixed(access):
            return
        chain = self.chains[self._chain_key(access)]
        sources = []
        if scan.init_hit & want == want:
            sources.append(chain.init)
        for entry, hit in scan.hits:
            if hit & want == want and entry.write is not access.write:
                sources.append(entry.write)
        word = self._chain_key(access)[0]
        if not sources:
            raise ModelError(f"{what}: old value {access.old:#x} of word {word:#x} "
                             "is not the whole word of any write it may read")
        access.chain_sources = sources
        chain.atomics.append(access)
        if not self._augment(chain, access):
            raise ModelError(f"{what}: old value {access.old:#x} of word {word:#x} "
                             "was already returned to another atomic")

    @staticmethod
    def _augment(chain, root):
        """Augmenting path that gives the new atomic a source no other atomic holds."""
        queue = deque([root])
        came_from = {}
        while queue:
            atomic = queue.popleft()
            for source in atomic.chain_sources:
                if id(source) in came_from:
                    continue
                came_from[id(source)] = (atomic, source)
                holder = chain.owner.get(id(source))
                if holder is not None:
                    queue.append(holder)
                    continue

                # Flip the path back to the root
                while True:
                    taker, taken = came_from[id(source)]
                    previous = taker.chain_source
                    chain.owner[id(taken)] = taker
                    taker.chain_source = taken
                    if taker is root:
                        return True
                    source = previous
        return False

    def _check_chains(self):
        """A word that only atomics wrote must hold one serial chain from its initial value."""
        for (word, size), chain in self.chains.items():
            if not chain.atomics or len(chain.atomics) != chain.accepted:
                continue
            access = chain.atomics[0]
            if self._mixed(access):
                continue
            base, lane_offset, _ = access.word
            log = self.logs[base]
            groups = ((1 << (size // 4)) - 1) << (lane_offset // 4)
            if log.stored4 & groups:
                continue
            start = log.init >> (8 * lane_offset) & ((1 << (8 * size)) - 1)
            edges = [(atomic.old, atomic.result) for atomic in chain.atomics]
            if not _has_trail(start, edges):
                raise ModelError(f"atomics to word {word:#x} ({len(edges)} of them) do not form one serial "
                                 f"chain from its initial value {start:#x}")

    # Completion

    def finish(self, access, cycle):
        """The last response beat of a request that succeeded."""
        self.tick(cycle)
        access.respond = cycle
        req = access.req
        write = access.write
        what = f"cu {access.cu} warp {access.warp} tag {req.tag}"
        if write is not None:
            write.respond = cycle
            self.pending_writes[(access.cu, access.warp)].pop(write.uid, None)
            for older in write.older:
                self.obligations.append((cycle, older, f"{what} release"))
        if req.op == Op.LOAD:
            self.counts["loads_checked"] += 1
        if req.op == Op.FENCE:
            for older in access.older:
                self.obligations.append((cycle, older, f"{what} release fence"))
        if is_acquire(req) and req.scope != Scope.WG:
            self.acquired[access.cu].append(cycle)
            if req.scope == Scope.SYSTEM:
                self.host_bounds[(access.cu, access.warp)] = access.accept
            if access.sources:
                floor = set(self.floors.get((access.cu, access.warp), ()))
                for source in access.sources:
                    floor.update(older.uid for older in source.older)
                self.floors[(access.cu, access.warp)] = frozenset(floor)
        self._release_reader(access)

    def _release_reader(self, access):
        if access.waiting == 0 and access.respond is not None:
            self.readers.pop(access.uid, None)

    def drop(self, access):
        """Withdraw a request that answered with an error: it had no effect."""
        access.respond = self.now
        access.dropped = True
        access.waiting = 0
        self.readers.pop(access.uid, None)
        write = access.write
        if write is None:
            return
        write.dropped = True
        write.respond = self.now
        self.pending_writes.get((access.cu, access.warp), {}).pop(write.uid, None)
        if access.word is not None:
            self.chains[self._chain_key(access)].accepted -= 1
        for base, entry in write.entries.items():
            log = self.logs[base]
            log.unanswered.pop(write.uid, None)
            entries = log.by_cu.get(write.cu, [])
            if entry in entries:
                entries.remove(entry)
            for cu in range(N_CU):
                self.regions.pop((cu, base), None)
        write.entries = {}
        self._wake(write)

    def _wake(self, write):
        """A write's value is now known, or it never happened: rerun the reads waiting on it."""
        for item in self.waiters.pop(write.uid, ()):
            item.count -= 1
            access = item.access
            if item.count or access.dropped:
                continue
            access.waiting -= 1
            if access.req.op == Op.ATOMIC:
                self._check_atomic_read(access, item.cycle, item.observed, item.what)
            else:
                self._check_read(access, item.base, item.cycle, item.observed, item.want, item.what)
            self._release_reader(access)

    # End of test or epoch

    def close(self, complete):
        """End-of-epoch checks. complete says every request was answered."""
        waiting = {id(item): item for items in self.waiters.values() for item in items
                   if not item.access.dropped}
        if complete:
            self._settle_obligations(self.now + 1)
            if waiting:
                item = next(iter(waiting.values()))
                raise ModelError(f"{item.what}: {len(waiting)} reads still wait for atomics that never answered")
            self._check_chains()
        else:
            self.counts["dropped_checks"] += len(waiting)
            self.obligations = []
            self._check_chains()

    # Queries

    def allowed_values(self, cu, req, byte_addr, access=None):
        """Values a read of one byte may return now, None standing for an unanswered atomic."""
        base = byte_addr & ~(SECTOR_BYTES - 1)
        log = self._log(base)
        limit = self.now + 1
        if access is not None and base in access.bounds:
            accept = access.accept
            bound = access.bounds[base]
            floor = access.floor
            host_bound = access.host_bound
        else:
            accept = limit
            if req.op == Op.LOAD and req.scope == Scope.WG:
                bound = self._bound(cu, base, accept)
            else:
                bound = accept
            floor = self.floors.get((cu, req.warp), frozenset())
            host_bound = self.host_bounds.get((cu, req.warp), NO_HOST_BOUND)
        lane = byte_addr - base
        scan = self._scan(log, cu, accept, bound, limit, floor, 0xFF << (8 * lane), req.warp,
                          host_bound=host_bound)
        return scan.allowed(lane)

    def host_allowed_values(self, byte_addr):
        """Values a host read of one byte of host memory may return now."""
        base = byte_addr & ~(SECTOR_BYTES - 1)
        lane = byte_addr - base
        limit = self.now + 1
        scan = self._scan(self._log(base), HOST, limit, limit, limit, frozenset(), 0xFF << (8 * lane))
        return scan.allowed(lane)


def _sector_pieces(addr, data):
    """Sector base, 32-bit byte mask and lane-placed value of each sector that bytes at addr
    touch."""
    end = addr + len(data)
    base = addr & ~(SECTOR_BYTES - 1)
    while base < end:
        low = max(addr, base)
        high = min(end, base + SECTOR_BYTES)
        byte_mask = ((1 << (high - low)) - 1) << (low - base)
        value = int.from_bytes(data[low - addr:high - addr], "little") << (8 * (low - base))
        yield base, byte_mask, value
        base += SECTOR_BYTES


def _mismatch(scan, base, lane, observed, cycle, what):
    allowed = sorted(value for value in scan.allowed(lane) if value is not None)
    shown = ", ".join(f"{value:#04x}" for value in allowed[:16])
    if len(allowed) > 16:
        shown += ", ..."
    return (f"{what}: byte {base + lane:#x} read {observed >> (8 * lane) & 0xFF:#04x} "
            f"at cycle {cycle}, allowed {{{shown}}}")


def _has_trail(start, edges):
    """A directed trail from start uses every edge exactly once."""
    balance = {}
    neighbours = {}
    for source, target in edges:
        balance[source] = balance.get(source, 0) + 1
        balance[target] = balance.get(target, 0) - 1
        neighbours.setdefault(source, set()).add(target)
        neighbours.setdefault(target, set()).add(source)
    if start not in neighbours:
        return False
    heads = [node for node, value in balance.items() if value > 0]
    tails = [node for node, value in balance.items() if value < 0]
    if heads or tails:
        if heads != [start] or balance[start] != 1 or len(tails) != 1 or balance[tails[0]] != -1:
            return False
    seen = {start}
    stack = [start]
    while stack:
        for node in neighbours[stack.pop()]:
            if node not in seen:
                seen.add(node)
                stack.append(node)
    return len(seen) == len(neighbours)
